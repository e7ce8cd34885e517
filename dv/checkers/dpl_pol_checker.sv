// Polarization descriptor checker

`include "dpl_defs.vh"

module dpl_pol_checker #(
    parameter LATENCY = 23
) (
    input wire                              aclk,
    input wire                              aresetn,
    input wire [                      17:0] act_pol_floor,
    input wire                              s_valid,
    input wire                              s_sof,
    input wire                              s_eol,
    input wire                              s_eof,
    input wire [            `DPL_LANES-1:0] s_mask,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s0,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s1,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s2,
    input wire [            `DPL_LANES-1:0] s_sat,
    input wire [            `DPL_LANES-1:0] s_pad,
    input wire                              m_valid,
    input wire                              m_sof,
    input wire                              m_eol,
    input wire                              m_eof,
    input wire [            `DPL_LANES-1:0] m_mask,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] m_s0,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] m_s1,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] m_s2,
    input wire [`DPL_LANES*`DPL_DOLP_W-1:0] m_dolp,
    input wire [`DPL_LANES*`DPL_AOLP_W-1:0] m_aolp,
    input wire [            `DPL_LANES-1:0] m_sat,
    input wire [            `DPL_LANES-1:0] m_pad,
    input wire [            `DPL_LANES-1:0] m_clamp,
    input wire [            `DPL_LANES-1:0] m_floor
);

  localparam LANES = `DPL_LANES;
  localparam STK_W = `DPL_STK_W;
  localparam DOLP_W = `DPL_DOLP_W;
  localparam AOLP_W = `DPL_AOLP_W;
  localparam AGE_W = $clog2(LATENCY + 1);

  localparam LANE_W = 3 * STK_W + 3;
  localparam BEAT_W = LANES * LANE_W + LANES + 3;

  // Count cycles since reset, up to the latency
  reg [AGE_W-1:0] age_reg;
  always @(posedge aclk) begin
    if (!aresetn) begin
      age_reg <= '0;
    end else if (age_reg != LATENCY[AGE_W-1:0]) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  wire settled = age_reg == LATENCY[AGE_W-1:0];

  // Expected pass-through fields, one entry a cycle
  wire [BEAT_W-1:0] beat_in;
  reg [BEAT_W-1:0] beat_reg[0:LATENCY-1];
  reg valid_reg[0:LATENCY-1];

  integer k;
  always @(posedge aclk) begin
    beat_reg[0]  <= beat_in;
    valid_reg[0] <= aresetn && s_valid;
    for (k = 1; k < LATENCY; k = k + 1) begin
      beat_reg[k]  <= beat_reg[k-1];
      valid_reg[k] <= aresetn && valid_reg[k-1];
    end
  end

  wire [BEAT_W-1:0] beat_out = beat_reg[LATENCY-1];
  wire expect_valid = valid_reg[LATENCY-1];

  assign beat_in[LANES+2:0] = {s_mask, s_eof, s_eol, s_sof};

  // Beat timing
  a_valid_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(m_valid));

  a_quiet_after_reset :
  assert property (@(posedge aclk) disable iff (!aresetn) !settled |-> !m_valid);

  a_valid_latency :
  assert property (@(posedge aclk) disable iff (!aresetn) settled |-> m_valid == expect_valid);

  a_control_latency :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> {m_mask, m_eof, m_eol, m_sof} == beat_out[LANES+2:0]);

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam BASE = LANES + 3 + LANE_W * l;
      wire [STK_W-1:0] in_s0 = s_s0[STK_W*l+:STK_W];
      wire [STK_W-1:0] in_s1 = s_s1[STK_W*l+:STK_W];
      wire [STK_W-1:0] in_s2 = s_s2[STK_W*l+:STK_W];
      wire [STK_W-1:0] out_s0 = m_s0[STK_W*l+:STK_W];
      wire [STK_W-1:0] out_s1 = m_s1[STK_W*l+:STK_W];
      wire [STK_W-1:0] out_s2 = m_s2[STK_W*l+:STK_W];
      wire [DOLP_W-1:0] dolp = m_dolp[DOLP_W*l+:DOLP_W];
      wire [AOLP_W-1:0] aolp = m_aolp[AOLP_W*l+:AOLP_W];
      wire below_in = !s_pad[l] && ($signed(in_s0) <= $signed({1'b0, act_pol_floor}));
      wire [3*STK_W-1:0] stokes_in = s_pad[l] ? '0 : {in_s2, in_s1, in_s0};
      wire [LANE_W-1:0] lane_out = beat_out[BASE+:LANE_W];

      assign beat_in[BASE+:LANE_W] = {stokes_in, below_in, s_pad[l], s_sat[l]};

      // Flags and Stokes values follow their beat
      a_flags :
      assert property (@(posedge aclk) disable iff (!aresetn)
          m_valid |-> {m_floor[l], m_pad[l], m_sat[l]} == lane_out[2:0]);

      a_stokes :
      assert property (@(posedge aclk) disable iff (!aresetn)
          m_valid |-> {out_s2, out_s1, out_s0} == lane_out[LANE_W-1:3]);

      // Invalid pixels
      a_pad :
      assert property (@(posedge aclk) disable iff (!aresetn)
          m_valid && m_pad[l] |->
          dolp == '0 && aolp == `DPL_AOLP16_INVALID && !m_clamp[l] && !m_floor[l] &&
          out_s0 == '0 && out_s1 == '0 && out_s2 == '0);

      a_floor :
      assert property (@(posedge aclk) disable iff (!aresetn)
          m_valid && m_floor[l] |->
          dolp == '0 && aolp == `DPL_AOLP16_INVALID && !m_clamp[l]);

      // Valid pixels
      a_angle_valid :
      assert property (@(posedge aclk) disable iff (!aresetn)
          m_valid && !m_pad[l] && !m_floor[l] |-> aolp != `DPL_AOLP16_INVALID);

      a_clamp :
      assert property (@(posedge aclk) disable iff (!aresetn)
          m_valid && m_clamp[l] |-> dolp == {DOLP_W{1'b1}});

      a_known :
      assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> !$isunknown(
          {dolp, aolp, m_clamp[l], m_floor[l], m_pad[l], m_sat[l]}
      ));

      c_clamp :
      cover property (@(posedge aclk) disable iff (!aresetn) m_valid && m_clamp[l]);

      c_floor :
      cover property (@(posedge aclk) disable iff (!aresetn) m_valid && m_floor[l]);

      c_pad :
      cover property (@(posedge aclk) disable iff (!aresetn) m_valid && m_pad[l]);

      c_angle_last :
      cover property (@(posedge aclk) disable iff (!aresetn)
          m_valid && aolp == `DPL_AOLP16_INVALID - 1'b1);
    end
  endgenerate

endmodule

bind dpl_pol dpl_pol_checker #(.LATENCY(LATENCY)) u_pol_checker (.*);
