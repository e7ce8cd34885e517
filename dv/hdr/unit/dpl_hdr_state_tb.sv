// State reader and writer for the unit testbench

`include "dpl_hdr_defs.vh"

module dpl_hdr_state_tb #(
    parameter IN_FLIGHT = 20
) (
    input wire aclk,
    input wire aresetn,

    // Memory read channels
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [`DPL_HDR_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [ `DPL_HDR_BUS_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    // Memory write channels
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    output wire [   `DPL_HDR_ADDR_W-1:0] m_axi_awaddr,
    output wire [                   7:0] m_axi_awlen,
    output wire [                   2:0] m_axi_awsize,
    output wire [                   1:0] m_axi_awburst,
    output wire [                   3:0] m_axi_awcache,
    output wire [                   2:0] m_axi_awprot,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    output wire [    `DPL_HDR_BUS_W-1:0] m_axi_wdata,
    output wire [`DPL_HDR_BUS_BYTES-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    input  wire [                   1:0] m_axi_bresp,

    // Active set and frame tags
    input wire [     `DPL_HDR_X_W-1:0] act_width,
    input wire [     `DPL_HDR_Y_W-1:0] act_height,
    input wire [  `DPL_HDR_ADDR_W-1:0] act_base,
    input wire [ `DPL_HDR_PITCH_W-1:0] act_pitch,
    input wire [`DPL_HDR_STRIDE_W-1:0] act_stride,
    input wire                         sof_take,
    input wire                         frame_start,
    input wire                         frame_restart,
    input wire [                  1:0] frame_rd_buf,
    input wire [                  1:0] frame_wr_buf,

    // Credits and state beats
    output wire                             state_ok,
    input  wire                             state_take,
    input  wire                             state_pop,
    output wire [`DPL_HDR_STATE_BEAT_W-1:0] state_data,
    output wire                             rd_error,

    // New state beats
    input  wire                             s_valid,
    input  wire                             s_eol,
    input  wire                             s_eof,
    input  wire [`DPL_HDR_STATE_BEAT_W-1:0] s_state,
    output wire                             wr_space_ok,
    output wire                             wr_frame_done,
    output wire                             wr_error
);

  dpl_hdr_rd u_rd (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .act_width    (act_width),
      .act_height   (act_height),
      .act_base     (act_base),
      .act_pitch    (act_pitch),
      .act_stride   (act_stride),
      .sof_take     (sof_take),
      .frame_start  (frame_start),
      .frame_restart(frame_restart),
      .frame_rd_buf (frame_rd_buf),
      .state_ok     (state_ok),
      .state_take   (state_take),
      .state_pop    (state_pop),
      .state_data   (state_data),
      .rd_error     (rd_error)
  );

  dpl_hdr_wr #(
      .IN_FLIGHT(IN_FLIGHT)
  ) u_wr (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .act_width    (act_width),
      .act_height   (act_height),
      .act_base     (act_base),
      .act_pitch    (act_pitch),
      .act_stride   (act_stride),
      .frame_start  (frame_start),
      .frame_wr_buf (frame_wr_buf),
      .s_valid      (s_valid),
      .s_eol        (s_eol),
      .s_eof        (s_eof),
      .s_state      (s_state),
      .wr_space_ok  (wr_space_ok),
      .wr_frame_done(wr_frame_done),
      .wr_error     (wr_error)
  );

  // Port rules on both channels, as the block's own ports carry them
  dpl_hdr_axi_checker u_axi_checker (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp)
  );

endmodule
