// Per-color Stokes values and white balance

`include "dpl_cpd_defs.vh"

module dpl_cpd_stokes (
    input  wire                        aclk,
    input  wire                        aresetn,
    input  wire [`DPL_CPD_GAINS_W-1:0] act_gain,
    input  wire                        s_valid,
    input  wire                        s_sof,
    input  wire                        s_eol,
    input  wire                        s_eof,
    input  wire [`DPL_CPD_CHANS_W-1:0] s_channels,
    input  wire [  `DPL_CPD_LANES-1:0] s_sat,
    input  wire [  `DPL_CPD_LANES-1:0] s_black,
    output wire                        m_valid,
    output wire                        m_sof,
    output wire                        m_eol,
    output wire                        m_eof,
    output wire [  `DPL_CPD_OUT_W-1:0] m_pixels,
    output wire [  `DPL_CPD_LANES-1:0] m_sat,
    output wire [  `DPL_CPD_LANES-1:0] m_black
);

  localparam LANES = `DPL_CPD_LANES;
  localparam CHANNELS = `DPL_CPD_CHANNELS;
  localparam CHAN_W = `DPL_CPD_CHAN_W;
  localparam GAIN_W = `DPL_CPD_GAIN_W;
  localparam COMP_W = `DPL_CPD_COMP_W;
  localparam COMPS = `DPL_CPD_COMPS;
  localparam ANGLES = 4;
  localparam COLORS = 3;
  localparam ANGLE_W = CHAN_W + 1;
  localparam COLOR_W = ANGLES * ANGLE_W;

  // Quadrants of the channel code
  localparam QUAD_R = 0;
  localparam QUAD_GR = 1;
  localparam QUAD_GB = 2;
  localparam QUAD_B = 3;

  // Angle values, analysis, gain product, rounding
  localparam LATENCY = 4;
  localparam CTRL_W = 2 * LANES + 4;

  // Beat markers and flags, delayed to match the colors
  reg [CTRL_W-1:0] ctrl_reg[0:LATENCY-1];

  integer k;
  always @(posedge aclk) begin
    if (!aresetn) begin
      for (k = 0; k < LATENCY; k = k + 1) begin
        ctrl_reg[k] <= {CTRL_W{1'b0}};
      end
    end else begin
      ctrl_reg[0] <= {s_black, s_sat, s_eof, s_eol, s_sof, s_valid};
      for (k = 1; k < LATENCY; k = k + 1) begin
        ctrl_reg[k] <= ctrl_reg[k-1];
      end
    end
  end

  assign {m_black, m_sat, m_eof, m_eol, m_sof, m_valid} = ctrl_reg[LATENCY-1];

  genvar l;
  genvar a;
  genvar color;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam LANE_BASE = CHANNELS * CHAN_W * l;

      // Double red and blue, and add the two green quadrants, per angle
      reg [COLORS*COLOR_W-1:0] angles_reg;

      for (a = 0; a < ANGLES; a = a + 1) begin : g_angle
        wire [CHAN_W-1:0] red = s_channels[LANE_BASE+CHAN_W*(ANGLES*QUAD_R+a)+:CHAN_W];
        wire [CHAN_W-1:0] green_r = s_channels[LANE_BASE+CHAN_W*(ANGLES*QUAD_GR+a)+:CHAN_W];
        wire [CHAN_W-1:0] green_b = s_channels[LANE_BASE+CHAN_W*(ANGLES*QUAD_GB+a)+:CHAN_W];
        wire [CHAN_W-1:0] blue = s_channels[LANE_BASE+CHAN_W*(ANGLES*QUAD_B+a)+:CHAN_W];

        always @(posedge aclk) begin
          angles_reg[COLOR_W*0+ANGLE_W*a+:ANGLE_W] <= {red, 1'b0};
          angles_reg[COLOR_W*1+ANGLE_W*a+:ANGLE_W] <= {1'b0, green_r} + {1'b0, green_b};
          angles_reg[COLOR_W*2+ANGLE_W*a+:ANGLE_W] <= {blue, 1'b0};
        end
      end

      // Colors red, green, blue
      for (color = 0; color < COLORS; color = color + 1) begin : g_color
        localparam COMP_BASE = COMP_W * (COMPS * l + 3 * color);

        dpl_cpd_stokes_color u_color (
            .aclk    (aclk),
            .act_gain(act_gain[GAIN_W*color+:GAIN_W]),
            .s_angles(angles_reg[COLOR_W*color+:COLOR_W]),
            .m_s0    (m_pixels[COMP_BASE+COMP_W*0+:COMP_W]),
            .m_s1    (m_pixels[COMP_BASE+COMP_W*1+:COMP_W]),
            .m_s2    (m_pixels[COMP_BASE+COMP_W*2+:COMP_W])
        );
      end
    end
  endgenerate

endmodule
