// Color-polarization demosaic testbench top

`include "dpl_cpd_defs.vh"

module dpl_cpd_tb (
    input  wire                             aclk,
    input  wire                             aresetn,

    input  wire                             s_axis_video_tvalid,
    output wire                             s_axis_video_tready,
    input  wire [63:0]                      s_axis_video_tdata,
    input  wire [0:0]                       s_axis_video_tuser,
    input  wire                             s_axis_video_tlast,

    output wire                             m_axis_stokes_tvalid,
    input  wire                             m_axis_stokes_tready,
    output wire [`DPL_CPD_OUT_W-1:0]        m_axis_stokes_tdata,
    output wire [`DPL_CPD_KEEP_W-1:0]       m_axis_stokes_tkeep,
    output wire [`DPL_CPD_TUSER_W-1:0]      m_axis_stokes_tuser,
    output wire                             m_axis_stokes_tlast,

    input  wire                             s_axil_awvalid,
    output wire                             s_axil_awready,
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0]  s_axil_awaddr,
    input  wire [2:0]                       s_axil_awprot,
    input  wire                             s_axil_wvalid,
    output wire                             s_axil_wready,
    input  wire [31:0]                      s_axil_wdata,
    input  wire [3:0]                       s_axil_wstrb,
    output wire                             s_axil_bvalid,
    input  wire                             s_axil_bready,
    output wire [1:0]                       s_axil_bresp,
    input  wire                             s_axil_arvalid,
    output wire                             s_axil_arready,
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0]  s_axil_araddr,
    input  wire [2:0]                       s_axil_arprot,
    output wire                             s_axil_rvalid,
    input  wire                             s_axil_rready,
    output wire [31:0]                      s_axil_rdata,
    output wire [1:0]                       s_axil_rresp,

    output wire                             irq,

    // Driven by the cover module's probe, and left undriven in a netlist build without checkers
    output wire                             probe_beat_handled,
    output wire                             probe_sof_handled,
    output wire                             probe_reg_write,
    output wire [2:0]                       probe_irq_event,
    output wire [`DPL_CPD_ERR_W-1:0]        probe_geom_err
);

  dpl_cpd_top u_dut (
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
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq)
  );

endmodule
