// Interpolation checker

`include "dpl_cpd_defs.vh"

module dpl_cpd_interp_checker #(
    parameter LATENCY = 3
) (
    input wire                        aclk,
    input wire                        aresetn,
    input wire                        act_mode,
    input wire [  `DPL_CPD_MAP_W-1:0] act_map,
    input wire                        s_valid,
    input wire                        s_sof,
    input wire                        s_eol,
    input wire                        s_eof,
    input wire                        m_valid,
    input wire                        m_sof,
    input wire                        m_eol,
    input wire                        m_eof,
    input wire [`DPL_CPD_CHANS_W-1:0] m_channels,
    input wire [  `DPL_CPD_LANES-1:0] m_sat,
    input wire [  `DPL_CPD_LANES-1:0] m_black
);

  localparam LANES = `DPL_CPD_LANES;
  localparam CHANNELS = `DPL_CPD_CHANNELS;
  localparam CHAN_W = `DPL_CPD_CHAN_W;
  localparam LANE_W = CHANNELS * CHAN_W;
  localparam FRACTION_W = CHAN_W - `DPL_CPD_PIX_W;
  localparam [CHAN_W-1:0] CHAN_MAX = 16 * ((1 << `DPL_CPD_PIX_W) - 1);
  localparam CTRL_W = 4;

  // Channel values are defined only for a map that holds every code once
  reg [CHANNELS-1:0] codes_seen;

  integer n;
  always @(*) begin
    codes_seen = {CHANNELS{1'b0}};
    for (n = 0; n < CHANNELS; n = n + 1) begin
      codes_seen[act_map[4*n+:4]] = 1'b1;
    end
  end

  wire permutation = &codes_seen;

  // Expected markers, one entry a cycle
  reg [CTRL_W-1:0] expect_reg[0:LATENCY-1];

  integer k;
  always @(posedge aclk) begin
    if (!aresetn) begin
      for (k = 0; k < LATENCY; k = k + 1) begin
        expect_reg[k] <= {CTRL_W{1'b0}};
      end
    end else begin
      expect_reg[0] <= {s_eof, s_eol, s_sof, s_valid};
      for (k = 1; k < LATENCY; k = k + 1) begin
        expect_reg[k] <= expect_reg[k-1];
      end
    end
  end

  // Beat timing
  a_valid_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {m_valid, m_sof, m_eol, m_eof}
  ));

  a_latency :
  assert property (@(posedge aclk) disable iff (!aresetn)
      {m_eof, m_eol, m_sof, m_valid} == expect_reg[LATENCY-1]);

  a_flags_known :
  assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> !$isunknown(
      {m_sat, m_black}
  ));

  // Superpixel output sits in lane 0 alone, as whole 12-bit codes
  a_super_lanes_zero :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid && act_mode == `DPL_CPD_MODE_SUPER |->
      m_channels[LANE_W*LANES-1:LANE_W] == '0 && m_sat[LANES-1:1] == '0 &&
      m_black[LANES-1:1] == '0);

  genvar l;
  genvar c;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      for (c = 0; c < CHANNELS; c = c + 1) begin : g_channel
        wire [CHAN_W-1:0] channel = m_channels[LANE_W*l+CHAN_W*c+:CHAN_W];

        a_channel_known :
        assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> !$isunknown(channel));

        a_channel_range :
        assert property (@(posedge aclk) disable iff (!aresetn)
            m_valid && permutation |-> channel <= CHAN_MAX);

        if (l == 0) begin : g_super
          a_super_whole :
          assert property (@(posedge aclk) disable iff (!aresetn)
              m_valid && act_mode == `DPL_CPD_MODE_SUPER |-> channel[FRACTION_W-1:0] == '0);
        end
      end

      c_sat :
      cover property (@(posedge aclk) disable iff (!aresetn) m_valid && m_sat[l]);

      c_black :
      cover property (@(posedge aclk) disable iff (!aresetn) m_valid && m_black[l]);
    end
  endgenerate

  c_super :
  cover property (@(posedge aclk) disable iff (!aresetn)
      m_valid && act_mode == `DPL_CPD_MODE_SUPER);

  c_full_scale :
  cover property (@(posedge aclk) disable iff (!aresetn)
      m_valid && m_channels[CHAN_W-1:0] == CHAN_MAX);

endmodule

bind dpl_cpd_interp dpl_cpd_interp_checker #(.LATENCY(LATENCY)) u_interp_checker (.*);
