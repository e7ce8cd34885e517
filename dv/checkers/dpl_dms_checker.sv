// Demosaic checker

`include "dpl_defs.vh"

module dpl_dms_checker (
    input logic                               aclk,
    input logic                               aresetn,
    input logic [               `DPL_X_W-3:0] act_beats,
    input logic [               `DPL_Y_W-1:0] act_height,
    input logic [                        1:0] act_dms,
    input logic                               act_half,
    input logic                               space_ok,
    input logic [                        1:0] state_reg,
    input logic                               flush_take,
    input logic                               lb_rd_reg,
    input logic                               lb_wr_reg,
    input logic [                        9:0] lb_addr_reg,
    input logic                               s_valid,
    input logic                               s_sof,
    input logic                               s_eol,
    input logic                               s_eof,
    input logic                               m_valid,
    input logic                               m_sof,
    input logic                               m_eol,
    input logic                               m_eof,
    input logic [             `DPL_LANES-1:0] m_mask,
    input logic [`DPL_LANES*4*`DPL_INT_W-1:0] m_int,
    input logic [             `DPL_LANES-1:0] m_sat,
    input logic [             `DPL_LANES-1:0] m_pad
);

  localparam int LANES = `DPL_LANES;
  localparam int PIXEL_W = 4 * `DPL_INT_W;
  localparam logic [1:0] ST_STREAM = 2'd0;

  logic        half;
  logic [12:0] beats_expected;
  logic [13:0] lines_expected;
  logic [12:0] beat_count_reg;
  logic [13:0] line_count_reg;
  logic        frame_open_reg;

  // Output size of the frame in flight
  assign half = (act_dms == `DPL_DMS_SUPER) && act_half;
  assign beats_expected = half ? ({2'b0, act_beats} + 13'd1) >> 1 : {2'b0, act_beats};
  assign lines_expected = half ? ((act_height + 14'd1) >> 1) : act_height;

  // Count output beats and lines
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      beat_count_reg <= '0;
      line_count_reg <= '0;
      frame_open_reg <= 1'b0;
    end else if (m_valid) begin
      if (m_eol) begin
        beat_count_reg <= '0;
        line_count_reg <= m_eof ? '0 : line_count_reg + 14'd1;
      end else begin
        beat_count_reg <= beat_count_reg + 13'd1;
      end
      frame_open_reg <= !m_eof;
    end
  end

  // Input contract
  a_sof_valid :
  assert property (@(posedge aclk) disable iff (!aresetn) (s_sof || s_eol || s_eof) |-> s_valid);
  a_eof_eol :
  assert property (@(posedge aclk) disable iff (!aresetn) s_eof |-> s_eol);
  a_no_input_in_flush :
  assert property (@(posedge aclk) disable iff (!aresetn) (state_reg != ST_STREAM) |-> !s_valid);

  // Flush waits for space downstream
  a_flush_space :
  assert property (@(posedge aclk) disable iff (!aresetn) flush_take |-> space_ok);

  // One line buffer access a cycle
  a_single_port :
  assert property (@(posedge aclk) disable iff (!aresetn) !(lb_rd_reg && lb_wr_reg));

  // Pairs of the specification's widest line
  a_addr_range :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (lb_rd_reg || lb_wr_reg) |-> (lb_addr_reg < 10'd672));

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
  a_line_beats :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> (m_eol == (beat_count_reg + 13'd1 == beats_expected)));
  a_frame_lines :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (m_valid && m_eol) |-> (m_eof == (line_count_reg + 14'd1 == lines_expected)));

  // Only the last half-resolution beat of an odd-beat line is short
  a_mask :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (m_valid && m_mask != {LANES{1'b1}}) |->
      (half && m_eol && act_beats[0] && m_mask == {{(LANES / 2) {1'b0}}, {(LANES / 2) {1'b1}}}));

  // Pad and empty lanes carry nothing
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_pad_zero :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (m_valid && (m_pad[lane] || !m_mask[lane])) |->
        (m_int[lane*PIXEL_W+:PIXEL_W] == '0 && !m_sat[lane]));
    a_empty_not_pad :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (m_valid && !m_mask[lane]) |-> !m_pad[lane]);
  end

endmodule

bind dpl_dms dpl_dms_checker u_dms_checker (
    .aclk       (aclk),
    .aresetn    (aresetn),
    .act_beats  (act_width[`DPL_X_W-1:2]),
    .act_height (act_height),
    .act_dms    (act_dms),
    .act_half   (act_half),
    .space_ok   (space_ok),
    .state_reg  (state_reg),
    .flush_take (flush_take),
    .lb_rd_reg  (lb_rd_reg),
    .lb_wr_reg  (lb_wr_reg),
    .lb_addr_reg(lb_addr_reg),
    .s_valid    (s_valid),
    .s_sof      (s_sof),
    .s_eol      (s_eol),
    .s_eof      (s_eof),
    .m_valid    (m_valid),
    .m_sof      (m_sof),
    .m_eol      (m_eol),
    .m_eof      (m_eof),
    .m_mask     (m_mask),
    .m_int      (m_int),
    .m_sat      (m_sat),
    .m_pad      (m_pad)
);
