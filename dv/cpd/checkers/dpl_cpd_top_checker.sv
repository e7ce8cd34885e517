// Port protocol checker for dpl_cpd_top

`include "dpl_cpd_defs.vh"

module dpl_cpd_top_checker (
    input logic aclk,
    input logic aresetn,

    input logic        s_axis_video_tvalid,
    input logic        s_axis_video_tready,
    input logic [63:0] s_axis_video_tdata,
    input logic [ 0:0] s_axis_video_tuser,
    input logic        s_axis_video_tlast,

    input logic                        m_axis_stokes_tvalid,
    input logic                        m_axis_stokes_tready,
    input logic [  `DPL_CPD_OUT_W-1:0] m_axis_stokes_tdata,
    input logic [ `DPL_CPD_KEEP_W-1:0] m_axis_stokes_tkeep,
    input logic [`DPL_CPD_TUSER_W-1:0] m_axis_stokes_tuser,
    input logic                        m_axis_stokes_tlast,

    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        irq,

    // Last beat of a frame taken at the output
    input logic frame_done
);

  localparam int LANES = `DPL_CPD_LANES;
  localparam int PIX_W = `DPL_CPD_OUT_PIX_W;
  localparam int KEEP_PIX_W = PIX_W / 8;

  logic             take;
  logic             first_reg;
  logic [LANES-1:0] keep_whole;
  logic [LANES-1:0] absent_clear;

  assign take = m_axis_stokes_tvalid && m_axis_stokes_tready;

  // Expect a start of frame on the first beat after reset and after each frame's last beat
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      first_reg <= 1'b1;
    end else if (take) begin
      first_reg <= frame_done;
    end
  end

  // Each pixel is kept whole or not at all, and an absent pixel carries zeros
  always_comb begin
    for (int pixel = 0; pixel < LANES; pixel++) begin
      keep_whole[pixel] = (m_axis_stokes_tkeep[pixel*KEEP_PIX_W+:KEEP_PIX_W] == '0)
          || (m_axis_stokes_tkeep[pixel*KEEP_PIX_W+:KEEP_PIX_W] == '1);
      absent_clear[pixel] = m_axis_stokes_tkeep[pixel*KEEP_PIX_W]
          || (m_axis_stokes_tdata[pixel*PIX_W+:PIX_W] == '0
          && m_axis_stokes_tuser[2*pixel+1+:2] == 2'b00);
    end
  end

  // Quiet ports in reset. The readies are low in every cycle of reset, and
  // the valids and irq come from registers, so they are low from the cycle
  // after the first edge with aresetn low.
  a_reset_readies :
  assert property (@(posedge aclk) !aresetn |-> !s_axis_video_tready && !s_axil_awready
                   && !s_axil_wready && !s_axil_arready)
  else $error("ready high while aresetn is low");

  a_reset_valids :
  assert property (@(posedge aclk) !aresetn |=> !m_axis_stokes_tvalid && !s_axil_bvalid
                   && !s_axil_rvalid && !irq)
  else $error("valid or irq high after a reset edge");

  // Video input handshake, kept by the source
  a_video_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axis_video_tvalid && !s_axis_video_tready |=> s_axis_video_tvalid
                   && $stable(
      s_axis_video_tdata
  ) && $stable(
      s_axis_video_tuser
  ) && $stable(
      s_axis_video_tlast
  ))
  else $error("video beat changed before tready");

  // Stokes output handshake
  a_stokes_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axis_stokes_tvalid && !m_axis_stokes_tready |=> m_axis_stokes_tvalid
                   && $stable(
      m_axis_stokes_tdata
  ) && $stable(
      m_axis_stokes_tkeep
  ) && $stable(
      m_axis_stokes_tuser
  ) && $stable(
      m_axis_stokes_tlast
  ))
  else $error("Stokes beat changed before tready");

  a_stokes_sof_first :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axis_stokes_tvalid && m_axis_stokes_tuser[0] |-> first_reg)
  else $error("tuser[0] on a beat that does not start a frame");

  a_stokes_first_sof :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axis_stokes_tvalid && first_reg |-> m_axis_stokes_tuser[0])
  else $error("first beat of a frame without tuser[0]");

  a_stokes_keep_whole :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axis_stokes_tvalid |-> &keep_whole)
  else $error("tkeep %h splits a pixel", m_axis_stokes_tkeep);

  a_stokes_absent_clear :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axis_stokes_tvalid |-> &absent_clear)
  else $error("absent pixel with data or flags");

  a_stokes_done_last :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   frame_done |-> take && m_axis_stokes_tlast)
  else $error("frame done on a beat without tlast");

  // Control interface responses
  a_axil_b_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("AXI4-Lite B changed before bready");

  a_axil_r_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("AXI4-Lite R changed before rready");

  c_stokes_stall :
  cover property (@(posedge aclk) disable iff (!aresetn)
                  m_axis_stokes_tvalid && !m_axis_stokes_tready ##1 take);

endmodule

bind dpl_cpd_top dpl_cpd_top_checker u_cpd_top_checker (
    .aclk                (aclk),
    .aresetn             (aresetn),
    .s_axis_video_tvalid (s_axis_video_tvalid),
    .s_axis_video_tready (s_axis_video_tready),
    .s_axis_video_tdata  (s_axis_video_tdata),
    .s_axis_video_tuser  (s_axis_video_tuser),
    .s_axis_video_tlast  (s_axis_video_tlast),
    .m_axis_stokes_tvalid(m_axis_stokes_tvalid),
    .m_axis_stokes_tready(m_axis_stokes_tready),
    .m_axis_stokes_tdata (m_axis_stokes_tdata),
    .m_axis_stokes_tkeep (m_axis_stokes_tkeep),
    .m_axis_stokes_tuser (m_axis_stokes_tuser),
    .m_axis_stokes_tlast (m_axis_stokes_tlast),
    .s_axil_awready      (s_axil_awready),
    .s_axil_wready       (s_axil_wready),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_arready      (s_axil_arready),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .irq                 (irq),
    .frame_done          (frame_done)
);
