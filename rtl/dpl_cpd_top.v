// Color-polarization demosaic top level

`include "dpl_defs.vh"
`include "dpl_cpd_defs.vh"

module dpl_cpd_top (
    input wire aclk,
    input wire aresetn,

    // Video input
    input  wire        s_axis_video_tvalid,
    output wire        s_axis_video_tready,
    input  wire [63:0] s_axis_video_tdata,
    input  wire [ 0:0] s_axis_video_tuser,
    input  wire        s_axis_video_tlast,

    // Stokes output
    output wire                         m_axis_stokes_tvalid,
    input  wire                         m_axis_stokes_tready,
    output wire [   `DPL_CPD_OUT_W-1:0] m_axis_stokes_tdata,
    output wire [  `DPL_CPD_KEEP_W-1:0] m_axis_stokes_tkeep,
    output wire [ `DPL_CPD_TUSER_W-1:0] m_axis_stokes_tuser,
    output wire                         m_axis_stokes_tlast,

    // Control
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                     2:0] s_axil_awprot,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    output wire [                     1:0] s_axil_bresp,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                     2:0] s_axil_arprot,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,

    output wire irq
);

  // Beats that can be in flight between admission and the output FIFO
  localparam IN_FLIGHT = `DPL_CPD_FE_LATENCY + `DPL_CPD_WIN_LATENCY + `DPL_CPD_INTERP_LATENCY
      + `DPL_CPD_STOKES_LATENCY + `DPL_CPD_PACK_LATENCY;

  // Settings
  wire                          cfg_enable;
  wire [     `DPL_CPD_X_W-1:0] nxt_width;
  wire [     `DPL_CPD_Y_W-1:0] nxt_height;
  wire [     `DPL_CPD_X_W-1:0] act_width;
  wire [     `DPL_CPD_Y_W-1:0] act_height;
  wire [                  1:0] act_bits;
  wire                         act_mode;
  wire [   `DPL_CPD_MAP_W-1:0] act_map;
  wire [`DPL_CPD_BLACKS_W-1:0] act_black;
  wire [ `DPL_CPD_GAINS_W-1:0] act_gain;

  // Frame events
  wire                         fe_sof_take;
  wire [   `DPL_CPD_ERR_W-1:0] fe_err;
  wire                         fe_idle;
  wire                         space_ok;
  wire                         frame_written;
  wire                         frame_done;
  wire                         out_empty;

  // Front end to window
  wire                                       fe_valid;
  wire                                       fe_sof;
  wire                                       fe_eol;
  wire                                       fe_eof;
  wire [`DPL_CPD_LANES*`DPL_CPD_CELL_W-1:0] fe_pixels;

  // Window to interpolation
  wire                     win_valid;
  wire                     win_sof;
  wire                     win_eol;
  wire                     win_eof;
  wire [              1:0] win_row;
  wire [`DPL_CPD_WIN_W-1:0] win_window;

  // Interpolation to Stokes
  wire                        int_valid;
  wire                        int_sof;
  wire                        int_eol;
  wire                        int_eof;
  wire [`DPL_CPD_CHANS_W-1:0] int_channels;
  wire [ `DPL_CPD_LANES-1:0] int_sat;
  wire [ `DPL_CPD_LANES-1:0] int_black;

  // Stokes to output
  wire                      stk_valid;
  wire                      stk_sof;
  wire                      stk_eol;
  wire                      stk_eof;
  wire [`DPL_CPD_OUT_W-1:0] stk_pixels;
  wire [`DPL_CPD_LANES-1:0] stk_sat;
  wire [`DPL_CPD_LANES-1:0] stk_black;

  // Registers
  dpl_cpd_reg u_reg (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .cfg_enable    (cfg_enable),
      .nxt_width     (nxt_width),
      .nxt_height    (nxt_height),
      .act_width     (act_width),
      .act_height    (act_height),
      .act_bits      (act_bits),
      .act_mode      (act_mode),
      .act_map       (act_map),
      .act_black     (act_black),
      .act_gain      (act_gain),
      .fe_sof_take   (fe_sof_take),
      .fe_err        (fe_err),
      .frame_done    (frame_done),
      .pipe_idle     (fe_idle && out_empty)
  );

  // Geometry checker and pixel conditioning
  dpl_cpd_fe u_fe (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .s_axis_video_tvalid(s_axis_video_tvalid),
      .s_axis_video_tready(s_axis_video_tready),
      .s_axis_video_tdata (s_axis_video_tdata),
      .s_axis_video_tuser (s_axis_video_tuser),
      .s_axis_video_tlast (s_axis_video_tlast),
      .cfg_enable         (cfg_enable),
      .nxt_width          (nxt_width),
      .nxt_height         (nxt_height),
      .act_bits           (act_bits),
      .act_map            (act_map),
      .act_black          (act_black),
      .space_ok           (space_ok),
      .frame_written      (frame_written),
      .fe_sof_take        (fe_sof_take),
      .fe_err             (fe_err),
      .fe_idle            (fe_idle),
      .m_valid            (fe_valid),
      .m_sof              (fe_sof),
      .m_eol              (fe_eol),
      .m_eof              (fe_eof),
      .m_pixels           (fe_pixels)
  );

  // Line buffers and window
  dpl_cpd_win u_win (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_width (act_width),
      .act_height(act_height),
      .act_mode  (act_mode),
      .space_ok  (space_ok),
      .s_valid   (fe_valid),
      .s_sof     (fe_sof),
      .s_eol     (fe_eol),
      .s_eof     (fe_eof),
      .s_pixels  (fe_pixels),
      .m_valid   (win_valid),
      .m_sof     (win_sof),
      .m_eol     (win_eol),
      .m_eof     (win_eof),
      .m_row     (win_row),
      .m_window  (win_window)
  );

  // Sixteen-channel interpolation
  dpl_cpd_interp u_interp (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_mode  (act_mode),
      .act_map   (act_map),
      .s_valid   (win_valid),
      .s_sof     (win_sof),
      .s_eol     (win_eol),
      .s_eof     (win_eof),
      .s_row     (win_row),
      .s_window  (win_window),
      .m_valid   (int_valid),
      .m_sof     (int_sof),
      .m_eol     (int_eol),
      .m_eof     (int_eof),
      .m_channels(int_channels),
      .m_sat     (int_sat),
      .m_black   (int_black)
  );

  // Per-color Stokes and white balance
  dpl_cpd_stokes u_stokes (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_gain  (act_gain),
      .s_valid   (int_valid),
      .s_sof     (int_sof),
      .s_eol     (int_eol),
      .s_eof     (int_eof),
      .s_channels(int_channels),
      .s_sat     (int_sat),
      .s_black   (int_black),
      .m_valid   (stk_valid),
      .m_sof     (stk_sof),
      .m_eol     (stk_eol),
      .m_eof     (stk_eof),
      .m_pixels  (stk_pixels),
      .m_sat     (stk_sat),
      .m_black   (stk_black)
  );

  // Packing, output FIFO and stream master
  dpl_cpd_out #(
      .IN_FLIGHT(IN_FLIGHT)
  ) u_out (
      .aclk                (aclk),
      .aresetn             (aresetn),
      .act_mode            (act_mode),
      .s_valid             (stk_valid),
      .s_sof               (stk_sof),
      .s_eol               (stk_eol),
      .s_eof               (stk_eof),
      .s_pixels            (stk_pixels),
      .s_sat               (stk_sat),
      .s_black             (stk_black),
      .m_axis_stokes_tvalid(m_axis_stokes_tvalid),
      .m_axis_stokes_tready(m_axis_stokes_tready),
      .m_axis_stokes_tdata (m_axis_stokes_tdata),
      .m_axis_stokes_tkeep (m_axis_stokes_tkeep),
      .m_axis_stokes_tuser (m_axis_stokes_tuser),
      .m_axis_stokes_tlast (m_axis_stokes_tlast),
      .space_ok            (space_ok),
      .frame_written       (frame_written),
      .frame_done          (frame_done),
      .out_empty           (out_empty)
  );

endmodule
