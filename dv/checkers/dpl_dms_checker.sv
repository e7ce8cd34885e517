// Demosaic checker

`include "dpl_defs.vh"

module dpl_dms_checker (
    input logic                               aclk,
    input logic                               aresetn,
    input logic [               `DPL_X_W-3:0] act_beats,
    input logic [               `DPL_Y_W-1:0] act_height,
    input logic [                        1:0] act_dms,
    input logic                               act_half,
    input logic [                        7:0] act_dms_ratio,
    input logic [                        7:0] eff_layout,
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
    input logic [             `DPL_LANES-1:0] m_pad,
    input logic [`DPL_LANES*(`DPL_INT_W)-1:0] edge_grad_max,
    input logic [`DPL_LANES*(`DPL_INT_W)-1:0] edge_grad_min,
    input logic [             `DPL_LANES-1:0] edge_fallback,
    input logic                               edge_grad_valid,
    input logic                               edge_decide_valid
);

  localparam int LANES = `DPL_LANES;
  localparam int PIXEL_W = 4 * `DPL_INT_W;
  localparam logic [1:0] ST_STREAM = 2'd0;
  localparam logic [1:0] ST_FLUSH_LAST = 2'd2;
  localparam int INT_W = `DPL_INT_W;

  // Cycles from the gradient stage to the fall-back decision of the edge kernel
  localparam int EDGE_DECIDE = 2;

  logic        half;
  logic [12:0] beats_expected;
  logic [13:0] lines_expected;
  logic [12:0] beat_count_reg;
  logic [13:0] line_count_reg;
  logic        frame_open_reg;
  logic        edge_mode;
  logic        super_mode;
  logic [13:0] flush_expected;
  logic [13:0] flush_count_reg;
  logic [ 1:0] frames_inside_reg;
  logic [ 1:0] own_orientation   [2][2];

  // Output size of the frame in flight
  assign half = (act_dms == `DPL_DMS_SUPER) && act_half;
  assign beats_expected = half ? ({2'b0, act_beats} + 13'd1) >> 1 : {2'b0, act_beats};
  assign lines_expected = half ? ((act_height + 14'd1) >> 1) : act_height;
  assign edge_mode = act_dms == `DPL_DMS_EDGE;
  assign super_mode = act_dms == `DPL_DMS_SUPER;

  // Flush: one row and a closing beat, two rows in edge mode, the beat alone in
  // half resolution with an even height
  always_comb begin
    if (half && !act_height[0]) flush_expected = 14'd1;
    else if (edge_mode) flush_expected = {2'b00, act_beats, 1'b0} + 14'd1;
    else flush_expected = {3'b000, act_beats} + 14'd1;
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      flush_count_reg <= '0;
    end else if (flush_take) begin
      flush_count_reg <= (state_reg == ST_FLUSH_LAST) ? '0 : flush_count_reg + 14'd1;
    end
  end

  // Frames between their input start and their output end
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      frames_inside_reg <= '0;
    end else begin
      frames_inside_reg <= frames_inside_reg + 2'(s_valid && s_sof) - 2'(m_valid && m_eof);
    end
  end

  // Orientation at each output parity, in the layout's field order
  always_comb begin
    own_orientation[0][0] = eff_layout[1:0];
    own_orientation[0][1] = eff_layout[3:2];
    own_orientation[1][0] = eff_layout[5:4];
    own_orientation[1][1] = eff_layout[7:6];
  end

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

  // Input contract; the frame flags count only with valid
  a_eof_eol :
  assert property (@(posedge aclk) disable iff (!aresetn) (s_valid && s_eof) |-> s_eol);
  a_no_input_in_flush :
  assert property (@(posedge aclk) disable iff (!aresetn) (state_reg != ST_STREAM) |-> !s_valid);

  // Flush waits for space downstream
  a_flush_space :
  assert property (@(posedge aclk) disable iff (!aresetn) flush_take |-> space_ok);

  // Flush length per mode
  a_flush_length :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (flush_take && state_reg == ST_FLUSH_LAST) |-> (flush_count_reg + 14'd1 == flush_expected));

  // A frame has left before the next one enters, which the frame barrier needs
  a_frame_complete :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (s_valid && s_sof) |-> (frames_inside_reg == 2'd0));
  a_output_in_frame :
  assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> (frames_inside_reg != 2'd0));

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

  // Pad and empty lanes carry nothing. Every mode keeps the own orientation's
  // value exact, and superpixel every value.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_own_exact :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (m_valid && !half && !m_pad[lane]) |->
        (m_int[lane*PIXEL_W+INT_W*int'(own_orientation[line_count_reg[0]][lane%2])+:2] == 2'b00));
    a_super_exact :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (m_valid && super_mode && m_mask[lane]) |->
        (m_int[lane*PIXEL_W+0*INT_W+:2] == 2'b00 && m_int[lane*PIXEL_W+1*INT_W+:2] == 2'b00 &&
         m_int[lane*PIXEL_W+2*INT_W+:2] == 2'b00 && m_int[lane*PIXEL_W+3*INT_W+:2] == 2'b00));

    // Edge fall-back: the ratio test against the gradients two stages back
    a_edge_order :
    assert property (@(posedge aclk) disable iff (!aresetn)
        edge_grad_valid |-> (edge_grad_max[lane*INT_W+:INT_W] >= edge_grad_min[lane*INT_W+:INT_W]));
    a_edge_flat_falls_back :
    assert property (@(posedge aclk) disable iff (!aresetn) (edge_decide_valid && $past(
        edge_grad_max[lane*INT_W+:INT_W], EDGE_DECIDE
    ) == '0) |-> edge_fallback[lane]);
    a_edge_below_unity :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (edge_decide_valid && act_dms_ratio < 8'd16 && edge_fallback[lane]) |->
        ($past(
        edge_grad_max[lane*INT_W+:INT_W], EDGE_DECIDE
    ) == '0));
    a_edge_equal_falls_back :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (edge_decide_valid && act_dms_ratio >= 8'd16 && $past(
        edge_grad_max[lane*INT_W+:INT_W] == edge_grad_min[lane*INT_W+:INT_W], EDGE_DECIDE
    )) |-> edge_fallback[lane]);
    a_edge_full_ratio :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (edge_decide_valid && act_dms_ratio == 8'd255 && $past(
        {4'd0, edge_grad_max[lane*INT_W+:INT_W]} <= edge_grad_min[lane*INT_W+:INT_W] * 18'd15,
        EDGE_DECIDE
    )) |-> edge_fallback[lane]);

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
    .aclk(aclk),
    .aresetn(aresetn),
    .act_beats(act_width[`DPL_X_W-1:2]),
    .act_height(act_height),
    .act_dms(act_dms),
    .act_half(act_half),
    .act_dms_ratio(act_dms_ratio),
    .eff_layout(eff_layout),
    .space_ok(space_ok),
    .state_reg(state_reg),
    .flush_take(flush_take),
    .lb_rd_reg(lb_rd_reg),
    .lb_wr_reg(lb_wr_reg),
    .lb_addr_reg(lb_addr_reg),
    .s_valid(s_valid),
    .s_sof(s_sof),
    .s_eol(s_eol),
    .s_eof(s_eof),
    .m_valid(m_valid),
    .m_sof(m_sof),
    .m_eol(m_eol),
    .m_eof(m_eof),
    .m_mask(m_mask),
    .m_int(m_int),
    .m_sat(m_sat),
    .m_pad(m_pad),
    .edge_grad_max({
      u_edge.g_lane[3].f_max_reg,
      u_edge.g_lane[2].f_max_reg,
      u_edge.g_lane[1].f_max_reg,
      u_edge.g_lane[0].f_max_reg
    }),
    .edge_grad_min({
      u_edge.g_lane[3].f_min_reg,
      u_edge.g_lane[2].f_min_reg,
      u_edge.g_lane[1].f_min_reg,
      u_edge.g_lane[0].f_min_reg
    }),
    .edge_fallback({
      u_edge.g_lane[3].h_fallback_reg,
      u_edge.g_lane[2].h_fallback_reg,
      u_edge.g_lane[1].h_fallback_reg,
      u_edge.g_lane[0].h_fallback_reg
    }),
    .edge_grad_valid(u_edge.ctl_reg[5][0]),
    .edge_decide_valid(u_edge.ctl_reg[7][0])
);
