// Calibration checker

`include "dpl_defs.vh"

module dpl_cal_checker #(
    parameter int SEGMENTS = 6,
    parameter int DELAY = 5
) (
    input logic                             aclk,
    input logic                             aresetn,
    input logic                             s_valid,
    input logic                             s_sof,
    input logic                             s_eol,
    input logic                             s_eof,
    input logic [           `DPL_LANES-1:0] s_mask,
    input logic [           `DPL_LANES-1:0] s_sat,
    input logic [           `DPL_LANES-1:0] s_pad,
    input logic                             m_valid,
    input logic                             m_sof,
    input logic                             m_eol,
    input logic                             m_eof,
    input logic [           `DPL_LANES-1:0] m_mask,
    input logic [`DPL_LANES*`DPL_STK_W-1:0] m_s0,
    input logic [`DPL_LANES*`DPL_STK_W-1:0] m_s1,
    input logic [`DPL_LANES*`DPL_STK_W-1:0] m_s2,
    input logic [           `DPL_LANES-1:0] m_sat,
    input logic [           `DPL_LANES-1:0] m_pad,
    input logic                             step_valid,
    input logic                             step_sof,
    input logic                             step_eol,
    input logic                             step_eof,
    input logic [                      2:0] segment_state,
    input logic [                      3:0] segment_credits,
    input logic                             segment_push,
    input logic                             segment_pop,
    input logic [                      2:0] queue_count,
    input logic                             start_due,
    input logic                             start_valid,
    input logic                             head_valid,
    input logic                             head_match,
    input logic [                     10:0] head_begin,
    input logic [                     10:0] beat,
    input logic                             knot_wr,
    input logic                             knot_wr_bank,
    input logic                             knot_rd,
    input logic                             knot_rd_bank
);

  localparam int LANES = `DPL_LANES;
  localparam int STK_W = `DPL_STK_W;
  localparam int FLAGS_W = 3 + 3 * LANES;
  localparam int SEARCH_MAX = 9;
  localparam logic [3:0] CREDIT_MAX = SEGMENTS;
  localparam logic [2:0] QUEUE_MAX = SEGMENTS;
  localparam logic [4:0] SEARCH_LIMIT = SEARCH_MAX;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_SEARCH = 3'd2;

  logic [FLAGS_W-1:0] flags_in;
  logic [FLAGS_W-1:0] flags_out;
  logic [        4:0] search_cycles_reg;

  assign flags_in  = {s_sof, s_eol, s_eof, s_mask, s_sat, s_pad};
  assign flags_out = {m_sof, m_eol, m_eof, m_mask, m_sat, m_pad};

  // Count the cycles of the first cell search
  always_ff @(posedge aclk) begin
    if (!aresetn || segment_state != ST_SEARCH) begin
      search_cycles_reg <= '0;
    end else if (search_cycles_reg != '1) begin
      search_cycles_reg <= search_cycles_reg + 5'd1;
    end
  end

  // Beats leave in order after a fixed delay
  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {m_valid, m_sof, m_eol, m_eof}
  ));
  a_beat_out :
  assert property (@(posedge aclk) disable iff (!aresetn) s_valid |-> ##DELAY m_valid);
  a_beat_in :
  assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> ($past(
      s_valid, DELAY
  ) && flags_out == $past(
      flags_in, DELAY
  )));

  // Pad lanes give zero
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_pad_zero :
    assert property (@(posedge aclk) disable iff (!aresetn)
        (m_valid && m_pad[lane]) |->
        (m_s0[lane*STK_W+:STK_W] == '0 && m_s1[lane*STK_W+:STK_W] == '0
         && m_s2[lane*STK_W+:STK_W] == '0));
  end

  // Segment queue and its credits
  a_credit_bound :
  assert property (@(posedge aclk) disable iff (!aresetn) segment_credits <= CREDIT_MAX);
  a_queue_credited :
  assert property (@(posedge aclk) disable iff (!aresetn) queue_count <= segment_credits);
  a_queue_overflow :
  assert property (@(posedge aclk) disable iff (!aresetn)
      segment_push |-> (queue_count < QUEUE_MAX || segment_pop));
  a_queue_underflow :
  assert property (@(posedge aclk) disable iff (!aresetn) segment_pop |-> queue_count != '0);

  // Segments are ready before the beats that the stepper takes
  a_search_bound :
  assert property (@(posedge aclk) disable iff (!aresetn) search_cycles_reg <= SEARCH_LIMIT);
  a_input_in_frame :
  assert property (@(posedge aclk) disable iff (!aresetn) s_valid |-> segment_state != ST_IDLE);
  a_first_line_ready :
  assert property (@(posedge aclk) disable iff (!aresetn) (step_valid && step_sof) |-> !start_due);
  a_next_line_ready :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (step_valid && step_eol && !step_eof) |-> start_valid);
  a_head_ahead :
  assert property (@(posedge aclk) disable iff (!aresetn) head_valid |-> head_begin >= beat);
  a_head_match :
  assert property (@(posedge aclk) disable iff (!aresetn)
      head_match == (head_valid && head_begin == beat));

  // A table write never meets a read of the same bank
  a_bank_apart :
  assert property (@(posedge aclk) disable iff (!aresetn)
      !(knot_wr && knot_rd && knot_wr_bank == knot_rd_bank));

endmodule

bind dpl_cal dpl_cal_checker #(
    .SEGMENTS(SEGMENTS),
    .DELAY   (DELAY)
) u_cal_checker (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .s_valid        (s_valid),
    .s_sof          (s_sof),
    .s_eol          (s_eol),
    .s_eof          (s_eof),
    .s_mask         (s_mask),
    .s_sat          (s_sat),
    .s_pad          (s_pad),
    .m_valid        (m_valid),
    .m_sof          (m_sof),
    .m_eol          (m_eol),
    .m_eof          (m_eof),
    .m_mask         (m_mask),
    .m_s0           (m_s0),
    .m_s1           (m_s1),
    .m_s2           (m_s2),
    .m_sat          (m_sat),
    .m_pad          (m_pad),
    .step_valid     (flags_reg[0][FLAGS_W-1]),
    .step_sof       (flags_reg[0][FLAGS_W-2]),
    .step_eol       (flags_reg[0][FLAGS_W-3]),
    .step_eof       (flags_reg[0][FLAGS_W-4]),
    .segment_state  (u_segment.state_reg),
    .segment_credits(u_segment.credits_reg),
    .segment_push   (segment_push),
    .segment_pop    (segment_pop),
    .queue_count    (u_step.count_reg),
    .start_due      (u_step.start_due_reg),
    .start_valid    (u_step.start_valid_reg),
    .head_valid     (u_step.head_valid_reg),
    .head_match     (u_step.head_match_reg),
    .head_begin     (u_step.head_begin_reg),
    .beat           (u_step.beat_reg),
    .knot_wr        (u_segment.u_knots.wr_valid_reg),
    .knot_wr_bank   (u_segment.u_knots.wr_bank_reg),
    .knot_rd        (u_segment.u_knots.rd_en),
    .knot_rd_bank   (u_segment.u_knots.rd_bank)
);
