// Stokes checker

`include "dpl_cpd_defs.vh"

module dpl_cpd_stokes_checker #(
    parameter LATENCY = 4
) (
    input wire                        aclk,
    input wire                        aresetn,
    input wire                        s_valid,
    input wire                        s_sof,
    input wire                        s_eol,
    input wire                        s_eof,
    input wire [`DPL_CPD_CHANS_W-1:0] s_channels,
    input wire [  `DPL_CPD_LANES-1:0] s_sat,
    input wire [  `DPL_CPD_LANES-1:0] s_black,
    input wire                        m_valid,
    input wire                        m_sof,
    input wire                        m_eol,
    input wire                        m_eof,
    input wire [  `DPL_CPD_OUT_W-1:0] m_pixels,
    input wire [  `DPL_CPD_LANES-1:0] m_sat,
    input wire [  `DPL_CPD_LANES-1:0] m_black
);

  localparam LANES = `DPL_CPD_LANES;
  localparam CHANNELS = `DPL_CPD_CHANNELS;
  localparam CHAN_W = `DPL_CPD_CHAN_W;
  localparam COMP_W = `DPL_CPD_COMP_W;
  localparam COMPS = `DPL_CPD_COMPS;
  localparam COLORS = 3;
  localparam [CHAN_W-1:0] CHAN_MAX = 16 * ((1 << `DPL_CPD_PIX_W) - 1);
  localparam CTRL_W = 3 * LANES + 4;

  // Largest codes with a gain below 2.0 and 12-bit values
  localparam [COMP_W-1:0] S0_MAX = 16'd65519;
  localparam signed [COMP_W-1:0] LINEAR_MAX = 16'sd32760;

  // Lanes whose channel values are those of 12-bit pixels; a map that is not
  // a permutation leaves them undefined
  wire [LANES-1:0] channels_ok;

  // Expected markers and flags, one entry a cycle
  reg [CTRL_W-1:0] expect_reg[0:LATENCY-1];

  integer k;
  always @(posedge aclk) begin
    if (!aresetn) begin
      for (k = 0; k < LATENCY; k = k + 1) begin
        expect_reg[k] <= {CTRL_W{1'b0}};
      end
    end else begin
      expect_reg[0] <= {channels_ok, s_black, s_sat, s_eof, s_eol, s_sof, s_valid};
      for (k = 1; k < LATENCY; k = k + 1) begin
        expect_reg[k] <= expect_reg[k-1];
      end
    end
  end

  // Beat timing and flags
  a_valid_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {m_valid, m_sof, m_eol, m_eof}
  ));

  a_latency :
  assert property (@(posedge aclk) disable iff (!aresetn)
      {m_eof, m_eol, m_sof, m_valid} == expect_reg[LATENCY-1][3:0]);

  a_flags :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> {m_black, m_sat} == expect_reg[LATENCY-1][2*LANES+3:4]);

  genvar l;
  genvar c;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [CHANNELS-1:0] channel_ok;
      wire lane_ok = expect_reg[LATENCY-1][2*LANES+4+l];

      for (c = 0; c < CHANNELS; c = c + 1) begin : g_channel
        assign channel_ok[c] = s_channels[CHAN_W*(CHANNELS*l+c)+:CHAN_W] <= CHAN_MAX;
      end

      assign channels_ok[l] = &channel_ok;

      // No component reaches the ends of its code range
      for (c = 0; c < COLORS; c = c + 1) begin : g_color
        localparam BASE = COMP_W * (COMPS * l + 3 * c);
        wire [COMP_W-1:0] s0 = m_pixels[BASE+:COMP_W];
        wire signed [COMP_W-1:0] s1 = $signed(m_pixels[BASE+COMP_W+:COMP_W]);
        wire signed [COMP_W-1:0] s2 = $signed(m_pixels[BASE+2*COMP_W+:COMP_W]);

        a_known :
        assert property (@(posedge aclk) disable iff (!aresetn) m_valid |-> !$isunknown(
            {s0, s1, s2}
        ));

        a_s0_range :
        assert property (@(posedge aclk) disable iff (!aresetn) m_valid && lane_ok |-> s0 <= S0_MAX);

        a_s1_range :
        assert property (@(posedge aclk) disable iff (!aresetn)
            m_valid && lane_ok |-> s1 <= LINEAR_MAX && s1 >= -LINEAR_MAX);

        a_s2_range :
        assert property (@(posedge aclk) disable iff (!aresetn)
            m_valid && lane_ok |-> s2 <= LINEAR_MAX && s2 >= -LINEAR_MAX);

        c_s0_top :
        cover property (@(posedge aclk) disable iff (!aresetn) m_valid && s0 == S0_MAX);

        c_s1_ends :
        cover property (@(posedge aclk) disable iff (!aresetn)
            m_valid && (s1 == LINEAR_MAX || s1 == -LINEAR_MAX));
      end
    end
  endgenerate

endmodule

bind dpl_cpd_stokes dpl_cpd_stokes_checker #(.LATENCY(LATENCY)) u_stokes_checker (.*);
