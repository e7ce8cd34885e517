// Color-polarization window checker

`include "dpl_cpd_defs.vh"

module dpl_cpd_win_checker (
    input logic                    aclk,
    input logic                    aresetn,
    input logic [`DPL_CPD_X_W-3:0] act_beats,
    input logic [`DPL_CPD_Y_W-1:0] act_height,
    input logic                    act_mode,
    input logic                    space_ok,
    input logic                    s_valid,
    input logic                    s_sof,
    input logic                    s_eol,
    input logic                    s_eof,
    input logic                    m_valid,
    input logic                    m_sof,
    input logic                    m_eol,
    input logic                    m_eof,
    input logic [             1:0] m_row,
    input logic                    flush_take,
    input logic                    close_take,
    input logic [             1:0] flush_rows_reg,
    input logic                    lb_rd_reg,
    input logic                    lb_wr_reg,
    input logic [             9:0] lb_addr_reg
);

  // Cycles from a beat or an emission decision to its window beat
  localparam int LATENCY = `DPL_CPD_WIN_LATENCY;
  localparam int X_W = `DPL_CPD_X_W;
  localparam int Y_W = `DPL_CPD_Y_W;

  logic           super_mode;
  logic [X_W-3:0] beats;
  logic [Y_W-1:0] rows_expected;
  logic [X_W-3:0] in_beat_reg;
  logic [Y_W-1:0] in_row_reg;
  logic [X_W-3:0] beat_count_reg;
  logic [Y_W-1:0] row_count_reg;
  logic           frame_open_reg;
  logic [    1:0] frames_inside_reg;

  // Output size of the frame in flight
  assign super_mode = act_mode == `DPL_CPD_MODE_SUPER;
  assign beats = act_beats;
  assign rows_expected = super_mode ? (act_height + Y_W'(3)) >> 2 : act_height;

  // Count input beats and rows
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_beat_reg <= '0;
      in_row_reg  <= '0;
    end else if (s_valid) begin
      if (s_eol) begin
        in_beat_reg <= '0;
        in_row_reg  <= s_eof ? '0 : (s_sof ? Y_W'(1) : in_row_reg + Y_W'(1));
      end else begin
        in_beat_reg <= s_sof ? (X_W - 2)'(1) : in_beat_reg + (X_W - 2)'(1);
        if (s_sof) in_row_reg <= '0;
      end
    end
  end

  // Count output beats and rows
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      beat_count_reg <= '0;
      row_count_reg  <= '0;
      frame_open_reg <= 1'b0;
    end else if (m_valid) begin
      if (m_eol) begin
        beat_count_reg <= '0;
        row_count_reg  <= m_eof ? '0 : row_count_reg + Y_W'(1);
      end else begin
        beat_count_reg <= beat_count_reg + (X_W - 2)'(1);
      end
      frame_open_reg <= !m_eof;
    end
  end

  // Frames between their first input beat and their last window beat
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      frames_inside_reg <= '0;
    end else begin
      frames_inside_reg <= frames_inside_reg + 2'(s_valid && s_sof) - 2'(m_valid && m_eof);
    end
  end

  // Input contract: whole lines of the frame's width, and no beat during the flush
  a_in_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(s_valid));
  a_in_eol :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (s_valid && !s_sof) |-> (s_eol == (in_beat_reg + (X_W - 2)'(1) == beats)));
  a_in_eof :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (s_valid && s_eof) |-> (s_eol && in_row_reg + Y_W'(1) == act_height));
  a_no_input_in_flush :
  assert property (@(posedge aclk) disable iff (!aresetn) (flush_rows_reg != 2'd0) |-> !s_valid);
  a_frame_barrier :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (s_valid && s_sof) |-> (frames_inside_reg == 2'd0));

  // Beats that the unit makes itself wait for space downstream
  a_flush_space :
  assert property (@(posedge aclk) disable iff (!aresetn) flush_take |-> space_ok);
  a_close_space :
  assert property (@(posedge aclk) disable iff (!aresetn) close_take |-> space_ok);
  a_emit_cause :
  assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> $past(
      s_valid || space_ok, LATENCY
  ));

  // One line buffer access a cycle, inside the widest line
  a_single_port :
  assert property (@(posedge aclk) disable iff (!aresetn) !(lb_rd_reg && lb_wr_reg));
  a_addr_range :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (lb_rd_reg || lb_wr_reg) |-> ({1'b0, lb_addr_reg} < {1'b0, beats[X_W-3:1]}));

  // Output framing
  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {m_valid, m_sof, m_eol, m_eof}
  ));
  a_flags_valid :
  assert property (@(posedge aclk) disable iff (!aresetn) (m_sof || m_eol || m_eof) |-> m_valid);
  a_eof_is_eol :
  assert property (@(posedge aclk) disable iff (!aresetn) m_eof |-> m_eol);
  a_sof_opens :
  assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> (m_sof == !frame_open_reg));
  a_row_beats :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> (m_eol == (beat_count_reg + (X_W - 2)'(1) == beats)));
  a_frame_rows :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (m_valid && m_eol) |-> (m_eof == (row_count_reg + Y_W'(1) == rows_expected)));
  a_row_phase :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> (m_row == (super_mode ? 2'd0 : row_count_reg[1:0])));
  a_output_in_frame :
  assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> (frames_inside_reg != 2'd0));

endmodule

bind dpl_cpd_win dpl_cpd_win_checker u_cpd_win_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .act_beats(act_width[`DPL_CPD_X_W-1:2]),
    .act_height(act_height),
    .act_mode(act_mode),
    .space_ok(space_ok),
    .s_valid(s_valid),
    .s_sof(s_sof),
    .s_eol(s_eol),
    .s_eof(s_eof),
    .m_valid(m_valid),
    .m_sof(m_sof),
    .m_eol(m_eol),
    .m_eof(m_eof),
    .m_row(m_row),
    .flush_take(flush_take),
    .close_take(close_take),
    .flush_rows_reg(flush_rows_reg),
    .lb_rd_reg(lb_rd_reg),
    .lb_wr_reg(lb_wr_reg),
    .lb_addr_reg(lb_addr_reg)
);
