// Port protocol and frame barrier checker for dpl_hdr_top

`include "dpl_hdr_defs.vh"

module dpl_hdr_top_checker (
    input logic aclk,
    input logic aresetn,

    input logic        s_axis_video_tvalid,
    input logic        s_axis_video_tready,
    input logic [63:0] s_axis_video_tdata,
    input logic [ 2:0] s_axis_video_tuser,
    input logic        s_axis_video_tlast,

    input logic                      m_axis_video_tvalid,
    input logic                      m_axis_video_tready,
    input logic [`DPL_HDR_OUT_W-1:0] m_axis_video_tdata,
    input logic [               0:0] m_axis_video_tuser,
    input logic                      m_axis_video_tlast,

    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rready,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_bvalid,
    input logic m_axi_bready,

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

    // Frame events inside the block
    input logic       fe_sof_take,
    input logic       frame_start,
    input logic       frame_restart,
    input logic [1:0] frame_rd_buf,
    input logic [1:0] frame_wr_buf,
    input logic       wr_frame_done
);

  localparam int COUNT_W = 6;

  logic [COUNT_W-1:0] writes_open_reg;
  logic [COUNT_W-1:0] reads_open_reg;
  logic               aw_take;
  logic               b_take;
  logic               ar_take;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign b_take  = m_axi_bvalid && m_axi_bready;
  assign ar_take = m_axi_arvalid && m_axi_arready;

  // Count write bursts between address and response
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      writes_open_reg <= '0;
    end else begin
      writes_open_reg <= writes_open_reg + COUNT_W'(aw_take) - COUNT_W'(b_take);
    end
  end

  // Count read addresses since the frame started
  always_ff @(posedge aclk) begin
    if (!aresetn || fe_sof_take) begin
      reads_open_reg <= '0;
    end else if (ar_take && reads_open_reg != '1) begin
      reads_open_reg <= reads_open_reg + 1'b1;
    end
  end

  // Quiet ports in reset
  a_reset_readies :
  assert property (@(posedge aclk) !aresetn |-> !s_axis_video_tready && !s_axil_awready
                   && !s_axil_wready && !s_axil_arready && !m_axi_rready && !m_axi_bready)
  else $error("ready high while aresetn is low");

  a_reset_valids :
  assert property (@(posedge aclk) !aresetn |=> !m_axis_video_tvalid && !s_axil_bvalid
                   && !s_axil_rvalid && !irq && !m_axi_arvalid && !m_axi_awvalid
                   && !m_axi_wvalid)
  else $error("valid or irq high after a reset edge");

  // Response readies out of reset
  a_responses_ready :
  assert property (@(posedge aclk) aresetn |-> m_axi_rready && m_axi_bready)
  else $error("read data or write response refused out of reset");

  // Video input handshake, kept by the source
  a_video_in_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axis_video_tvalid && !s_axis_video_tready |=> s_axis_video_tvalid
                   && $stable(
      s_axis_video_tdata
  ) && $stable(
      s_axis_video_tuser
  ) && $stable(
      s_axis_video_tlast
  ))
  else $error("video input beat changed before tready");

  // Video output handshake
  a_video_out_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axis_video_tvalid && !m_axis_video_tready |=> m_axis_video_tvalid
                   && $stable(
      m_axis_video_tdata
  ) && $stable(
      m_axis_video_tuser
  ) && $stable(
      m_axis_video_tlast
  ))
  else $error("video output beat changed before tready");

  // Frame barrier: a frame starts with no write of the previous one open
  a_barrier_writes :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   fe_sof_take |-> writes_open_reg == '0 && !m_axi_awvalid && !m_axi_wvalid)
  else $error("start of frame handled with %0d write bursts open", writes_open_reg);

  a_barrier_done :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   wr_frame_done |-> writes_open_reg == '0)
  else $error("frame's writes done with %0d bursts open", writes_open_reg);

  // A steady frame never reads the buffer it writes, and a restart frame reads nothing
  a_ring_apart :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   frame_start && !frame_restart |-> frame_rd_buf != frame_wr_buf)
  else $error("frame reads and writes buffer %0d", frame_wr_buf);

  a_restart_no_read :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   !frame_start && frame_restart && !fe_sof_take |-> !m_axi_arvalid)
  else $error("read address in a restart frame");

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

  c_video_out_stall :
  cover property (@(posedge aclk) disable iff (!aresetn)
                  m_axis_video_tvalid && !m_axis_video_tready ##1 m_axis_video_tvalid
                  && m_axis_video_tready);

  c_reads_open_at_sixteen :
  cover property (@(posedge aclk) disable iff (!aresetn) reads_open_reg >= 16);

endmodule

bind dpl_hdr_top dpl_hdr_top_checker u_hdr_top_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .s_axis_video_tdata (s_axis_video_tdata),
    .s_axis_video_tuser (s_axis_video_tuser),
    .s_axis_video_tlast (s_axis_video_tlast),
    .m_axis_video_tvalid(m_axis_video_tvalid),
    .m_axis_video_tready(m_axis_video_tready),
    .m_axis_video_tdata (m_axis_video_tdata),
    .m_axis_video_tuser (m_axis_video_tuser),
    .m_axis_video_tlast (m_axis_video_tlast),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rready       (m_axi_rready),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .irq                (irq),
    .fe_sof_take        (fe_sof_take),
    .frame_start        (frame_start),
    .frame_restart      (frame_restart),
    .frame_rd_buf       (frame_rd_buf),
    .frame_wr_buf       (frame_wr_buf),
    .wr_frame_done      (wr_frame_done)
);
