// HDR front end

`include "dpl_hdr_defs.vh"

module dpl_hdr_fe (
    input  wire                         aclk,
    input  wire                         aresetn,
    input  wire                         s_axis_video_tvalid,
    output wire                         s_axis_video_tready,
    input  wire [                 63:0] s_axis_video_tdata,
    input  wire [                  2:0] s_axis_video_tuser,
    input  wire                         s_axis_video_tlast,
    input  wire                         cfg_enable,
    input  wire [     `DPL_HDR_X_W-1:0] nxt_width,
    input  wire [     `DPL_HDR_Y_W-1:0] nxt_height,
    input  wire [                  2:0] nxt_expo_count,
    input  wire                         nxt_expo_counted,
    input  wire [                  1:0] nxt_expo_first,
    input  wire                         nxt_sync,
    input  wire                         nxt_restart,
    input  wire [                  1:0] nxt_ring,
    input  wire [                  1:0] act_bits,
    input  wire [   `DPL_HDR_PIX_W-1:0] act_clip,
    input  wire [`DPL_HDR_BLACKS_W-1:0] act_black,
    input  wire                         space_ok,
    input  wire                         state_ok,
    input  wire                         frame_written,
    input  wire                         wr_error,
    output wire                         fe_sof_take,
    output wire [   `DPL_HDR_ERR_W-1:0] fe_err,
    output wire                         fe_tag_err,
    output wire                         fe_idle,
    output wire                         frame_start,
    output wire [                  1:0] frame_expo,
    output wire                         frame_restart,
    output wire                         frame_pass,
    output wire [                  1:0] frame_rd_buf,
    output wire [                  1:0] frame_wr_buf,
    output wire                         state_take,
    output wire                         m_valid,
    output wire                         m_sof,
    output wire                         m_eol,
    output wire                         m_eof,
    output wire                         m_pad,
    output wire [ `DPL_HDR_CELLS_W-1:0] m_cells
);

  localparam TAG_W = `DPL_HDR_TAG_W;
  localparam SLICE_W = 64 + 3 + 1;

  // Input register slice
  wire             slice_ready;
  wire             in_valid;
  wire             in_ready;
  wire [     63:0] in_data;
  wire [TAG_W-1:0] in_tag;
  wire             in_sof;
  wire             in_eol;

  // Keep s_axis_video_tvalid off the skid data enables. The port's hold
  // padding at the slow corner leaves its path little setup time.
  dpl_skid #(
      .WIDTH          (SLICE_W),
      .SKID_LOAD_EMPTY(1)
  ) u_slice (
      .aclk   (aclk),
      .aresetn(aresetn),
      .s_valid(s_axis_video_tvalid),
      .s_ready(slice_ready),
      .s_data ({s_axis_video_tlast, s_axis_video_tuser, s_axis_video_tdata}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data ({in_eol, in_tag, in_sof, in_data})
  );

  // The slice empties in the first reset cycle, so hold the port refused
  // through the whole reset
  assign s_axis_video_tready = aresetn && slice_ready;

  // Admit a beat only with room downstream and its state in the block
  wire        admit_ok = space_ok && state_ok;

  // Geometry checker
  wire        geom_valid;
  wire        geom_sof;
  wire        geom_eol;
  wire        geom_eof;
  wire        geom_pad;
  wire [63:0] geom_data;

  // Only the row parity selects a black level
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 1:0] geom_row;
  /* verilator lint_on UNUSEDSIGNAL */

  // The tag is read at the head of the slice in the cycle of the handle, so
  // the frame's tags are registered at the same edge as the active set, and
  // the checker's own copy of it is left open
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_geom_check #(
      .X_W      (`DPL_HDR_X_W),
      .Y_W      (`DPL_HDR_Y_W),
      .ERR_W    (`DPL_HDR_ERR_W),
      .DATA_W   (64),
      .SOF_SPLIT(1)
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
      .space_ok     (admit_ok),
      .frame_written(frame_written),
      .sof_take     (fe_sof_take),
      .sof_tag      (),
      .admit        (state_take),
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

  // Frame tags, registered with the active set
  dpl_hdr_fe_frame u_frame (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .cfg_enable      (cfg_enable),
      .wr_error        (wr_error),
      .sof_take        (fe_sof_take),
      .sof_tag         (in_tag),
      .nxt_expo_count  (nxt_expo_count),
      .nxt_expo_counted(nxt_expo_counted),
      .nxt_expo_first  (nxt_expo_first),
      .nxt_sync        (nxt_sync),
      .nxt_restart     (nxt_restart),
      .nxt_ring        (nxt_ring),
      .fe_tag_err      (fe_tag_err),
      .frame_start     (frame_start),
      .frame_expo      (frame_expo),
      .frame_restart   (frame_restart),
      .frame_pass      (frame_pass),
      .frame_rd_buf    (frame_rd_buf),
      .frame_wr_buf    (frame_wr_buf)
  );

  // Sample conditioning. The first beat leaves the checker at least two
  // cycles after its start of frame was handled, so the frame's own active
  // set is loaded by then.
  dpl_hdr_fe_cond u_cond (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .act_bits (act_bits),
      .act_clip (act_clip),
      .act_black(act_black),
      .s_valid  (geom_valid),
      .s_sof    (geom_sof),
      .s_eol    (geom_eol),
      .s_eof    (geom_eof),
      .s_pad    (geom_pad),
      .s_row_odd(geom_row[0]),
      .s_data   (geom_data),
      .m_valid  (m_valid),
      .m_sof    (m_sof),
      .m_eol    (m_eol),
      .m_eof    (m_eof),
      .m_pad    (m_pad),
      .m_cells  (m_cells)
  );

endmodule
