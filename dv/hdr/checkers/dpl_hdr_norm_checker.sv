// HDR normalization checker

`include "dpl_hdr_defs.vh"

module dpl_hdr_norm_checker #(
    parameter int LATENCY = `DPL_HDR_NORM_LATENCY
) (
    input logic aclk,
    input logic aresetn,

    input logic [                  1:0] frame_expo,
    input logic [ `DPL_HDR_GAINS_W-1:0] act_gain,
    input logic [`DPL_HDR_NOISES_W-1:0] act_noise,

    input logic                        s_valid,
    input logic                        s_sof,
    input logic                        s_eol,
    input logic                        s_eof,
    input logic                        s_pad,
    input logic [`DPL_HDR_CELLS_W-1:0] s_cells,

    input logic                             state_pop,
    input logic [`DPL_HDR_STATE_BEAT_W-1:0] state_data,

    input logic                       m_valid,
    input logic                       m_sof,
    input logic                       m_eol,
    input logic                       m_eof,
    input logic                       m_pad,
    input logic [`DPL_HDR_SMPS_W-1:0] m_samples
);

  localparam int LANES = `DPL_HDR_LANES;
  localparam int CELL_W = `DPL_HDR_CELL_W;
  localparam int STATE_W = `DPL_HDR_STATE_W;
  localparam int SMP_W = `DPL_HDR_SMP_W;
  localparam int VAL_W = `DPL_HDR_VAL_W;
  localparam int CONF_W = `DPL_HDR_CONF_W;
  localparam int PIX_W = `DPL_HDR_PIX_W;
  localparam int GAIN_W = `DPL_HDR_GAIN_W;
  localparam int NOISE_W = `DPL_HDR_NOISE_W;
  localparam int CTRL_W = 5;

  logic [CTRL_W-1:0] ctrl_reg[LATENCY];
  logic [`DPL_HDR_CELLS_W-1:0] cells_reg[LATENCY];
  logic [`DPL_HDR_STATE_BEAT_W-1:0] state_reg[LATENCY];
  logic busy;

  // Expected timing, flags and inputs of every beat in the pipeline
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      for (int stage = 0; stage < LATENCY; stage++) ctrl_reg[stage] <= '0;
    end else begin
      ctrl_reg[0] <= {s_pad, s_eof, s_eol, s_sof, s_valid};
      for (int stage = 1; stage < LATENCY; stage++) ctrl_reg[stage] <= ctrl_reg[stage-1];
    end
  end

  always_ff @(posedge aclk) begin
    cells_reg[0] <= s_cells;
    state_reg[0] <= state_data;
    for (int stage = 1; stage < LATENCY; stage++) begin
      cells_reg[stage] <= cells_reg[stage-1];
      state_reg[stage] <= state_reg[stage-1];
    end
  end

  always_comb begin
    busy = s_valid;
    for (int stage = 0; stage < LATENCY; stage++) busy = busy || ctrl_reg[stage][0];
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // State credits: one pop with every beat, and its data known
  assert_pop :
  assert property (state_pop == s_valid)
  else $error("%m: state_pop %0d with s_valid %0d", state_pop, s_valid);

  assert_state_known :
  assert property (s_valid |-> !$isunknown(state_data))
  else $error("%m: state word unknown in the cycle of its pop");

  // The gain register picks its exposure a cycle ahead of the first beat
  assert_settings_stable :
  assert property (busy |-> $stable({frame_expo, act_gain, act_noise}))
  else $error("%m: gain, noise or exposure changed with a beat in the pipeline");

  // Latency and flags
  assert_valid_known :
  assert property (!$isunknown(m_valid))
  else $error("%m: m_valid unknown");

  assert_latency :
  assert property (m_valid == ctrl_reg[LATENCY-1][0])
  else $error("%m: output valid differs from the input %0d cycles earlier", LATENCY);

  assert_flags :
  assert property (m_valid |-> {m_pad, m_eof, m_eol, m_sof} == ctrl_reg[LATENCY-1][4:1])
  else $error("%m: output flags differ from the input beat");

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CELL_W-1:0] cell_in = cells_reg[LATENCY-1][lane*CELL_W+:CELL_W];
      wire [STATE_W-2:0] state_in = state_reg[LATENCY-1][lane*STATE_W+:STATE_W-1];
      wire [SMP_W-1:0] sample = m_samples[lane*SMP_W+:SMP_W];
      wire pad = ctrl_reg[LATENCY-1][4];
      wire [PIX_W-1:0] x = cell_in[`DPL_HDR_CELL_X_LSB+:PIX_W];
      wire [3:0] level = cell_in[`DPL_HDR_CELL_LEVEL_LSB+:4];
      wire clip = cell_in[`DPL_HDR_CELL_CLIP];
      wire [VAL_W-1:0] v = state_in[`DPL_HDR_STATE_V_LSB+:VAL_W];
      wire [CONF_W-1:0] c = state_in[`DPL_HDR_STATE_C_LSB+:CONF_W];
      wire b = state_in[`DPL_HDR_STATE_B];
      wire [GAIN_W-1:0] gain = act_gain[GAIN_W*frame_expo+:GAIN_W];
      wire [NOISE_W-1:0] noise = act_noise[NOISE_W*level+:NOISE_W];
      wire [VAL_W-1:0] y_expect = VAL_W'((32'(x) * 32'(gain) + 32'd8) >> 4);
      wire [VAL_W-1:0] t_rounded = VAL_W'((32'(noise) * 32'(gain) + 32'd8) >> 4);
      wire live = !pad && c != '0;
      wire [VAL_W-1:0] d_expect = !live ? '0 : (y_expect >= v) ? y_expect - v : clip ? '0 : v - y_expect;
      wire [VAL_W-1:0] y = sample[`DPL_HDR_SMP_Y_LSB+:VAL_W];
      wire [VAL_W-1:0] d = sample[`DPL_HDR_SMP_D_LSB+:VAL_W];
      wire [VAL_W-1:0] t = sample[`DPL_HDR_SMP_T_LSB+:VAL_W];
      wire [CONF_W-1:0] c_out = sample[`DPL_HDR_SMP_C_LSB+:CONF_W];

      assert_known :
      assert property (m_valid |-> !$isunknown(sample))
      else $error("%m: unknown sample");

      assert_state_fields :
      assert property (m_valid |-> sample[`DPL_HDR_SMP_V_LSB+:VAL_W+CONF_W+1] == {b, c, v})
      else $error("%m: V, C or B differ from the state word");

      assert_cell_fields :
      assert property (m_valid |-> {sample[`DPL_HDR_SMP_LEVEL_LSB+:4], sample[`DPL_HDR_SMP_CLIP]} == {level, clip})
      else $error("%m: level or clip differ from the cell");

      assert_y :
      assert property (m_valid && !pad |-> y == y_expect)
      else $error("%m: y %0d, expected %0d", y, y_expect);

      assert_t :
      assert property (m_valid |-> t == (live ? t_rounded : '0))
      else $error("%m: t %0d, expected %0d", t, live ? t_rounded : '0);

      assert_d :
      assert property (m_valid |-> d == d_expect)
      else $error("%m: d %0d, expected %0d", d, d_expect);

      assert_no_estimate :
      assert property (m_valid && (m_pad || c_out == '0) |-> d == '0 && t == '0)
      else $error("%m: d or t set without an estimate");

      cover_clip_below :
      cover property (m_valid && live && clip && y_expect < v);

      cover_clip_above :
      cover property (m_valid && live && clip && y_expect > v);

      cover_below :
      cover property (m_valid && live && !clip && y_expect < v);

      cover_no_estimate :
      cover property (m_valid && !pad && c == '0);
    end
  endgenerate

  cover_pad :
  cover property (m_valid && m_pad);

  cover_back_to_back :
  cover property (s_valid && ctrl_reg[0][0] && ctrl_reg[1][0] && ctrl_reg[2][0]);

endmodule

bind dpl_hdr_norm dpl_hdr_norm_checker u_norm_checker (
    .aclk      (aclk),
    .aresetn   (aresetn),
    .frame_expo(frame_expo),
    .act_gain  (act_gain),
    .act_noise (act_noise),
    .s_valid   (s_valid),
    .s_sof     (s_sof),
    .s_eol     (s_eol),
    .s_eof     (s_eof),
    .s_pad     (s_pad),
    .s_cells   (s_cells),
    .state_pop (state_pop),
    .state_data(state_data),
    .m_valid   (m_valid),
    .m_sof     (m_sof),
    .m_eol     (m_eol),
    .m_eof     (m_eof),
    .m_pad     (m_pad),
    .m_samples (m_samples)
);
