// Front-end checker

`include "dpl_defs.vh"

module dpl_fe_checker (
    input logic                             aclk,
    input logic                             aresetn,
    input logic                             s_axis_video_tvalid,
    input logic                             s_axis_video_tready,
    input logic [                     63:0] s_axis_video_tdata,
    input logic [                      0:0] s_axis_video_tuser,
    input logic                             s_axis_video_tlast,
    input logic                             cfg_enable,
    input logic                             in_valid,
    input logic                             in_ready,
    input logic                             in_user,
    // Widths are whole beats, so the two low bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [             `DPL_X_W-1:0] act_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             `DPL_Y_W-1:0] act_height,
    input logic                             fe_sof_accept,
    input logic                             fe_frame_start,
    input logic                             fe_idle,
    input logic                             frame_retired,
    input logic                             dma_entry_free,
    input logic                             space_ok,
    input logic                             seq_valid,
    input logic                             crop_valid,
    input logic                             crop_tail_active,
    input logic                             crop_fill_active,
    input logic                             window_flush_active,
    input logic                             crop_produce,
    input logic                             line_pending_valid,
    input logic                             line_pending_load,
    input logic                             line_write,
    input logic                             m_valid,
    input logic                             m_sof,
    input logic                             m_eol,
    input logic                             m_eof,
    input logic [`DPL_LANES*`DPL_PIX_W-1:0] m_data,
    input logic [           `DPL_LANES-1:0] m_sat,
    input logic [           `DPL_LANES-1:0] m_pad
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;

  // Count frames between their start and their retirement
  logic [1:0] flight;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      flight <= 2'd0;
    end else begin
      flight <= flight + 2'(fe_frame_start) - 2'(frame_retired);
    end
  end

  // Track the output position
  logic [`DPL_X_W-3:0] out_col;
  logic [`DPL_Y_W-1:0] out_row;
  logic                out_open;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      out_col  <= '0;
      out_row  <= '0;
      out_open <= 1'b0;
    end else if (m_valid) begin
      if (m_eol) begin
        out_col <= '0;
        out_row <= m_eof ? '0 : out_row + 1'b1;
      end else begin
        out_col <= out_col + 1'b1;
      end
      out_open <= !m_eof;
    end
  end

  wire [`DPL_X_W-3:0] beat_last = act_width[`DPL_X_W-1:2] - 1'b1;
  wire [`DPL_Y_W-1:0] row_last = act_height - 1'b1;

  // Pad pixels carry value zero and no saturation
  logic [LANES*PIX_W-1:0] pad_mask;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pad_mask[lane*PIX_W+:PIX_W] = {PIX_W{m_pad[lane]}};
    end
  end

  // Reset and input handshake
  a_ready_in_reset :
  assert property (@(posedge aclk) !aresetn |-> !s_axis_video_tready);

  a_input_stable :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_video_tvalid && !s_axis_video_tready |=> s_axis_video_tvalid &&
      $stable(
      s_axis_video_tdata
  ) && $stable(
      s_axis_video_tuser
  ) && $stable(
      s_axis_video_tlast
  ));

  // A start of frame is taken from the input register slice
  a_sof_accept :
  assert property (@(posedge aclk) disable iff (!aresetn)
      fe_sof_accept |-> in_valid && in_ready && in_user && cfg_enable);

  // Frame barrier and frame events
  a_sof_apart_from_start :
  assert property (@(posedge aclk) disable iff (!aresetn) !(fe_sof_accept && fe_frame_start));

  a_barrier :
  assert property (@(posedge aclk) disable iff (!aresetn) fe_frame_start |-> $past(
      flight == 2'd0 && dma_entry_free
  ));

  a_one_frame_in_flight :
  assert property (@(posedge aclk) disable iff (!aresetn) flight <= 2'd1);

  a_retire_in_flight :
  assert property (@(posedge aclk) disable iff (!aresetn) frame_retired |-> flight != 2'd0);

  a_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) fe_idle |-> flight == 2'd0 && !out_open);

  // Beats are created only with space downstream
  a_accept_with_space :
  assert property (@(posedge aclk) disable iff (!aresetn) seq_valid |-> $past(space_ok));

  a_pad_rows_with_space :
  assert property (@(posedge aclk) disable iff (!aresetn)
      crop_fill_active && !crop_tail_active && !space_ok |=> !crop_valid);

  // No two sources meet in one cycle
  a_tail_alone :
  assert property (@(posedge aclk) disable iff (!aresetn) crop_tail_active |-> !crop_produce);

  a_flush_alone :
  assert property (@(posedge aclk) disable iff (!aresetn) window_flush_active |-> !crop_valid);

  a_line_write_in_time :
  assert property (@(posedge aclk) disable iff (!aresetn)
      line_pending_load |-> !line_pending_valid || line_write);

  // Output framing
  a_sof_first :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> m_sof == (out_col == '0 && out_row == '0));

  a_eol_last_beat :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> m_eol == (out_col == beat_last));

  a_eof_last_row :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> m_eof == (m_eol && out_row == row_last));

  a_pad_zero :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> (m_data & pad_mask) == '0 && (m_sat & m_pad) == '0);

endmodule

bind dpl_fe dpl_fe_checker u_fe_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .s_axis_video_tdata (s_axis_video_tdata),
    .s_axis_video_tuser (s_axis_video_tuser),
    .s_axis_video_tlast (s_axis_video_tlast),
    .cfg_enable         (cfg_enable),
    .in_valid           (in_valid),
    .in_ready           (in_ready),
    .in_user            (in_user),
    .act_width          (act_width),
    .act_height         (act_height),
    .fe_sof_accept      (fe_sof_accept),
    .fe_frame_start     (fe_frame_start),
    .fe_idle            (fe_idle),
    .frame_retired      (frame_retired),
    .dma_entry_free     (dma_entry_free),
    .space_ok           (space_ok),
    .seq_valid          (seq_valid),
    .crop_valid         (crop_valid),
    .crop_tail_active   (u_crop.tail_reg),
    .crop_fill_active   (u_crop.fill_reg),
    .window_flush_active(u_window.flush_reg),
    .crop_produce       (u_crop.produce),
    .line_pending_valid (u_window.pending_valid_reg),
    .line_pending_load  (u_window.v1_reg && u_window.odd1_reg && !u_window.flops1_reg),
    .line_write         (u_window.sram_write),
    .m_valid            (m_valid),
    .m_sof              (m_sof),
    .m_eol              (m_eol),
    .m_eof              (m_eof),
    .m_data             (m_data),
    .m_sat              (m_sat),
    .m_pad              (m_pad)
);
