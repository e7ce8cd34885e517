// HDR update checker

`include "dpl_hdr_defs.vh"

module dpl_hdr_update_checker #(
    parameter int LATENCY = `DPL_HDR_UPDATE_LATENCY
) (
    input logic aclk,
    input logic aresetn,

    input logic [                   1:0] frame_expo,
    input logic                          frame_pass,
    input logic [   `DPL_HDR_CONF_W-1:0] act_cmax,
    input logic [`DPL_HDR_WEIGHTS_W-1:0] act_weight,
    input logic [  `DPL_HDR_SHIFT_W-1:0] act_out_shift,
    input logic                          act_out_wide,

    input logic                       s_valid,
    input logic                       s_sof,
    input logic                       s_eol,
    input logic                       s_eof,
    input logic                       s_pad,
    input logic [`DPL_HDR_DECS_W-1:0] s_decided,

    input logic                             m_valid,
    input logic                             m_sof,
    input logic                             m_eol,
    input logic                             m_eof,
    input logic [       `DPL_HDR_OUT_W-1:0] m_pixels,
    input logic [`DPL_HDR_STATE_BEAT_W-1:0] m_state
);

  localparam int LANES = `DPL_HDR_LANES;
  localparam int DEC_W = `DPL_HDR_DEC_W;
  localparam int VAL_W = `DPL_HDR_VAL_W;
  localparam int CONF_W = `DPL_HDR_CONF_W;
  localparam int WEIGHT_W = `DPL_HDR_WEIGHT_W;
  localparam int STATE_W = `DPL_HDR_STATE_W;
  localparam int PIX_W = `DPL_HDR_OUT_PIX_W;
  localparam int SHIFT_MAX = 12;
  localparam int ROWS = 8;

  // Rows of the merge table
  localparam logic [2:0] ROW_KEEP = 3'd0;
  localparam logic [2:0] ROW_CLEAN_FIRST = 3'd1;
  localparam logic [2:0] ROW_CLEAN_MOVED = 3'd2;
  localparam logic [2:0] ROW_CLEAN_STATIC = 3'd3;
  localparam logic [2:0] ROW_CLIP_FIRST = 3'd4;
  localparam logic [2:0] ROW_CLIP_BOUND = 3'd5;
  localparam logic [2:0] ROW_CLIP_MOVED = 3'd6;
  localparam logic [2:0] ROW_CLIP_STATIC = 3'd7;

  localparam int CTRL_W = 4;
  localparam int ROWS_W = 3 * LANES;

  logic [CTRL_W-1:0] ctrl_reg[LATENCY];
  logic [DEC_W*LANES-1:0] decided_reg[LATENCY];
  logic [ROWS_W-1:0] rows_reg[LATENCY];
  logic [ROWS_W-1:0] rows_in;
  logic busy;

  // The row depends on the flags and C alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] row_of(input logic [DEC_W-1:0] dec, input logic keep);
    logic [CONF_W-1:0] c;
    logic b;
    logic clip;
    logic moved;
    c = dec[`DPL_HDR_SMP_C_LSB+:CONF_W];
    b = dec[`DPL_HDR_SMP_B];
    clip = dec[`DPL_HDR_SMP_CLIP];
    moved = dec[`DPL_HDR_DEC_MOVED];
    if (keep) return ROW_KEEP;
    if (!clip && c == '0) return ROW_CLEAN_FIRST;
    if (!clip) return moved ? ROW_CLEAN_MOVED : ROW_CLEAN_STATIC;
    if (c == '0) return b ? ROW_CLIP_BOUND : ROW_CLIP_FIRST;
    return moved ? ROW_CLIP_MOVED : ROW_CLIP_STATIC;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Classify the lanes of the incoming beat
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rows_in[3*lane+:3] = row_of(s_decided[lane*DEC_W+:DEC_W], s_pad || frame_pass);
    end
  end

  // Expected timing, flags and inputs of every beat in the pipeline
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      for (int stage = 0; stage < LATENCY; stage++) ctrl_reg[stage] <= '0;
    end else begin
      ctrl_reg[0] <= {s_eof, s_eol, s_sof, s_valid};
      for (int stage = 1; stage < LATENCY; stage++) ctrl_reg[stage] <= ctrl_reg[stage-1];
    end
  end

  always_ff @(posedge aclk) begin
    decided_reg[0] <= s_decided;
    rows_reg[0] <= rows_in;
    for (int stage = 1; stage < LATENCY; stage++) begin
      decided_reg[stage] <= decided_reg[stage-1];
      rows_reg[stage] <= rows_reg[stage-1];
    end
  end

  always_comb begin
    busy = s_valid;
    for (int stage = 0; stage < LATENCY; stage++) busy = busy || ctrl_reg[stage][0];
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Settings decoded by the register unit
  assert_shift_range :
  assert property (32'(act_out_shift) <= SHIFT_MAX)
  else $error("%m: output shift %0d past 12", act_out_shift);

  assert_cmax_nonzero :
  assert property (act_cmax != '0)
  else $error("%m: C_MAX of zero reached the update unit");

  // Settings hold still while a beat is inside, and for the cycle before it
  // enters, because the weight table is picked a cycle ahead
  assert_settings_stable :
  assert property (busy |-> $stable(
      {frame_expo, frame_pass, act_cmax, act_weight, act_out_shift, act_out_wide}
  ))
  else $error("%m: settings changed with a beat in the pipeline");

  // Latency and flags
  assert_valid_known :
  assert property (!$isunknown(m_valid))
  else $error("%m: m_valid unknown");

  assert_latency :
  assert property (m_valid == ctrl_reg[LATENCY-1][0])
  else $error("%m: output valid differs from the input %0d cycles earlier", LATENCY);

  assert_flags :
  assert property (m_valid |-> {m_eof, m_eol, m_sof} == ctrl_reg[LATENCY-1][3:1])
  else $error("%m: output flags differ from the input beat");

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [`DPL_HDR_SMP_CLIP-1:0] dec_in = decided_reg[LATENCY-1][lane*DEC_W+:`DPL_HDR_SMP_CLIP];
      wire [2:0] row = rows_reg[LATENCY-1][3*lane+:3];
      wire [2:0] row_now = rows_in[3*lane+:3];
      wire [STATE_W-1:0] word = m_state[lane*STATE_W+:STATE_W];
      wire [PIX_W-1:0] pixel = m_pixels[lane*PIX_W+:PIX_W];
      wire [VAL_W-1:0] new_v = word[`DPL_HDR_STATE_V_LSB+:VAL_W];
      wire [CONF_W-1:0] new_c = word[`DPL_HDR_STATE_C_LSB+:CONF_W];
      wire new_b = word[`DPL_HDR_STATE_B];
      wire [VAL_W-1:0] old_v = dec_in[`DPL_HDR_SMP_V_LSB+:VAL_W];
      wire [CONF_W-1:0] old_c = dec_in[`DPL_HDR_SMP_C_LSB+:CONF_W];
      wire old_b = dec_in[`DPL_HDR_SMP_B];
      wire [VAL_W-1:0] y = dec_in[`DPL_HDR_SMP_Y_LSB+:VAL_W];
      wire [PIX_W-1:0] full_scale = act_out_wide ? 16'hFFFF : 16'h0FFF;
      wire [`DPL_HDR_LEVEL_W-1:0] level_now = s_decided[lane*DEC_W+`DPL_HDR_SMP_LEVEL_LSB+:4];
      wire [WEIGHT_W-1:0] weight_now = act_weight[64*frame_expo+WEIGHT_W*level_now+:WEIGHT_W];
      wire [CONF_W-1:0] c_now = s_decided[lane*DEC_W+`DPL_HDR_SMP_C_LSB+:CONF_W];

      assert_known :
      assert property (m_valid |-> !$isunknown({word, pixel}))
      else $error("%m: unknown state or pixel");

      assert_top_bit :
      assert property (m_valid |-> !word[STATE_W-1])
      else $error("%m: bit 31 of a state word set");

      assert_keep :
      assert property (m_valid && row == ROW_KEEP |-> {new_b, new_c, new_v} == {old_b, old_c, old_v})
      else $error("%m: a pad or pass pixel changed its state");

      assert_sample_rows :
      assert property (m_valid && (row == ROW_CLEAN_FIRST || row == ROW_CLEAN_MOVED
          || row == ROW_CLIP_FIRST || row == ROW_CLIP_MOVED) |-> new_v == y)
      else $error("%m: row %0d did not take the sample", row);

      assert_bound_rows :
      assert property (m_valid && row >= ROW_CLIP_FIRST && row <= ROW_CLIP_MOVED |-> new_b && new_c == '0)
      else $error("%m: clipped row %0d is not a lower bound", row);

      assert_static_between :
      assert property (m_valid && row == ROW_CLEAN_STATIC |->
          (new_v >= old_v && new_v <= y) || (new_v <= old_v && new_v >= y))
      else $error("%m: merged value %0d outside %0d and %0d", new_v, old_v, y);

      assert_confidence_cap :
      assert property (m_valid && row != ROW_KEEP && row != ROW_CLIP_STATIC |-> new_c <= act_cmax)
      else $error("%m: confidence %0d above C_MAX", new_c);

      assert_lower_bound_code :
      assert property (m_valid && new_c == '0 && new_b |-> pixel == full_scale)
      else $error("%m: lower bound left as code %0d", pixel);

      assert_code_range :
      assert property (m_valid |-> pixel <= full_scale)
      else $error("%m: output code %0d above full scale", pixel);

      // Merge rows, and the ends of the arithmetic
      for (genvar r = 0; r < ROWS; r = r + 1) begin : g_row
        cover_row :
        cover property (s_valid && row_now == 3'(r));
      end

      cover_weight_zero :
      cover property (s_valid && row_now == ROW_CLEAN_STATIC && weight_now == '0);

      cover_largest_sum :
      cover property (s_valid && row_now == ROW_CLEAN_STATIC && c_now == 6'd63 && weight_now == 4'd15);

      cover_clamped :
      cover property (m_valid && pixel == full_scale && !(new_c == '0 && new_b));
    end
  endgenerate

  cover_pass_frame :
  cover property (s_valid && frame_pass);

  cover_pad :
  cover property (s_valid && s_pad && !frame_pass);

endmodule

bind dpl_hdr_update dpl_hdr_update_checker u_update_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .frame_expo   (frame_expo),
    .frame_pass   (frame_pass),
    .act_cmax     (act_cmax),
    .act_weight   (act_weight),
    .act_out_shift(act_out_shift),
    .act_out_wide (act_out_wide),
    .s_valid      (s_valid),
    .s_sof        (s_sof),
    .s_eol        (s_eol),
    .s_eof        (s_eof),
    .s_pad        (s_pad),
    .s_decided    (s_decided),
    .m_valid      (m_valid),
    .m_sof        (m_sof),
    .m_eol        (m_eol),
    .m_eof        (m_eof),
    .m_pixels     (m_pixels),
    .m_state      (m_state)
);
