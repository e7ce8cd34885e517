// Color-polarization front end

`include "dpl_cpd_defs.vh"

module dpl_cpd_fe (
    input  wire                                      aclk,
    input  wire                                      aresetn,
    input  wire                                      s_axis_video_tvalid,
    output wire                                      s_axis_video_tready,
    input  wire [                              63:0] s_axis_video_tdata,
    input  wire [                               0:0] s_axis_video_tuser,
    input  wire                                      s_axis_video_tlast,
    input  wire                                      cfg_enable,
    input  wire [                  `DPL_CPD_X_W-1:0] nxt_width,
    input  wire [                  `DPL_CPD_Y_W-1:0] nxt_height,
    input  wire [                               1:0] act_bits,
    input  wire [                `DPL_CPD_MAP_W-1:0] act_map,
    input  wire [             `DPL_CPD_BLACKS_W-1:0] act_black,
    input  wire                                      space_ok,
    input  wire                                      frame_written,
    output wire                                      fe_sof_take,
    output wire [                `DPL_CPD_ERR_W-1:0] fe_err,
    output wire                                      fe_idle,
    output wire                                      m_valid,
    output wire                                      m_sof,
    output wire                                      m_eol,
    output wire                                      m_eof,
    output wire [`DPL_CPD_LANES*`DPL_CPD_CELL_W-1:0] m_pixels
);

  localparam SLICE_W = 64 + 2;

  // Input register slice
  wire        slice_ready;
  wire        in_valid;
  wire        in_ready;
  wire [63:0] in_data;
  wire        in_sof;
  wire        in_eol;

  dpl_skid #(
      .WIDTH(SLICE_W)
  ) u_slice (
      .aclk   (aclk),
      .aresetn(aresetn),
      .s_valid(s_axis_video_tvalid),
      .s_ready(slice_ready),
      .s_data ({s_axis_video_tlast, s_axis_video_tuser[0], s_axis_video_tdata}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data ({in_eol, in_sof, in_data})
  );

  // The slice empties in the first reset cycle, so hold the port refused
  // through the whole reset
  assign s_axis_video_tready = aresetn && slice_ready;

  // Geometry checker
  wire        geom_valid;
  wire        geom_sof;
  wire        geom_eol;
  wire        geom_eof;
  wire        geom_pad;
  wire [ 1:0] geom_row;
  wire [63:0] geom_data;

  // Sent beats are read from m_valid, so the tag and admit outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_geom_check #(
      .X_W   (`DPL_CPD_X_W),
      .Y_W   (`DPL_CPD_Y_W),
      .ERR_W (`DPL_CPD_ERR_W),
      .DATA_W(64)
  ) u_geom (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .s_valid      (in_valid),
      .s_ready      (in_ready),
      .s_data       (in_data),
      .s_sof        (in_sof),
      .s_eol        (in_eol),
      .cfg_enable   (cfg_enable),
      .nxt_width    (nxt_width),
      .nxt_height   (nxt_height),
      .space_ok     (space_ok),
      .frame_written(frame_written),
      .sof_take     (fe_sof_take),
      .sof_tag      (),
      .admit        (),
      .fe_err       (fe_err),
      .fe_idle      (fe_idle),
      .m_valid      (geom_valid),
      .m_sof        (geom_sof),
      .m_eol        (geom_eol),
      .m_eof        (geom_eof),
      .m_pad        (geom_pad),
      .m_row        (geom_row),
      .m_data       (geom_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pixel conditioning, one cycle after the start of frame so that the frame's
  // own active set is loaded
  dpl_cpd_fe_cond u_cond (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .act_bits (act_bits),
      .act_map  (act_map),
      .act_black(act_black),
      .s_valid  (geom_valid),
      .s_sof    (geom_sof),
      .s_eol    (geom_eol),
      .s_eof    (geom_eof),
      .s_pad    (geom_pad),
      .s_row    (geom_row),
      .s_data   (geom_data),
      .m_valid  (m_valid),
      .m_sof    (m_sof),
      .m_eol    (m_eol),
      .m_eof    (m_eof),
      .m_pixels (m_pixels)
  );

endmodule
