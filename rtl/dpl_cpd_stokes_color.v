// Stokes values and white balance of one color

`include "dpl_cpd_defs.vh"

module dpl_cpd_stokes_color (
    input  wire                             aclk,
    input  wire [      `DPL_CPD_GAIN_W-1:0] act_gain,
    input  wire [(`DPL_CPD_CHAN_W+1)*4-1:0] s_angles,
    output wire [      `DPL_CPD_COMP_W-1:0] m_s0,
    output wire [      `DPL_CPD_COMP_W-1:0] m_s1,
    output wire [      `DPL_CPD_COMP_W-1:0] m_s2
);

  localparam GAIN_W = `DPL_CPD_GAIN_W;
  localparam COMP_W = `DPL_CPD_COMP_W;
  localparam ANGLE_W = `DPL_CPD_CHAN_W + 1;
  localparam SUM_W = ANGLE_W + 1;
  localparam PRODUCT_W = SUM_W + GAIN_W;

  // Angle values are in 1/32 and output codes in 1/4 of a 12-bit code
  localparam GAIN_FRACTION_W = 15;
  localparam ANGLE_FRACTION_W = 5;
  localparam CODE_FRACTION_W = 2;
  localparam SHIFT = GAIN_FRACTION_W + ANGLE_FRACTION_W - CODE_FRACTION_W;
  localparam HALF = SHIFT - 1;

  // Angles 0, 45, 90 and 135 degrees
  wire [ANGLE_W-1:0] angle_0 = s_angles[ANGLE_W*0+:ANGLE_W];
  wire [ANGLE_W-1:0] angle_45 = s_angles[ANGLE_W*1+:ANGLE_W];
  wire [ANGLE_W-1:0] angle_90 = s_angles[ANGLE_W*2+:ANGLE_W];
  wire [ANGLE_W-1:0] angle_135 = s_angles[ANGLE_W*3+:ANGLE_W];

  // Apply the ideal analysis matrix
  reg  [  SUM_W-1:0] total_reg;
  reg  [  SUM_W-1:0] linear_0_reg;
  reg  [  SUM_W-1:0] linear_45_reg;

  always @(posedge aclk) begin
    total_reg     <= {1'b0, angle_0} + {1'b0, angle_90};
    linear_0_reg  <= {1'b0, angle_0} - {1'b0, angle_90};
    linear_45_reg <= {1'b0, angle_45} - {1'b0, angle_135};
  end

  // Multiply by the gain, one product per stage
  localparam KEPT_W = PRODUCT_W - HALF;

  wire [SUM_W-1:0] gain_wide = {{SUM_W - GAIN_W{1'b0}}, act_gain};
  wire signed [SUM_W-1:0] gain_signed = $signed(gain_wide);

  // Register only the product bits from the rounding point up
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] total_product = total_reg * gain_wide;
  wire signed [PRODUCT_W-1:0] linear_0_product = $signed(linear_0_reg) * gain_signed;
  wire signed [PRODUCT_W-1:0] linear_45_product = $signed(linear_45_reg) * gain_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [KEPT_W-1:0] total_kept_reg;
  reg [KEPT_W-1:0] linear_0_kept_reg;
  reg [KEPT_W-1:0] linear_45_kept_reg;

  always @(posedge aclk) begin
    total_kept_reg     <= total_product[HALF+:KEPT_W];
    linear_0_kept_reg  <= linear_0_product[HALF+:KEPT_W];
    linear_45_kept_reg <= linear_45_product[HALF+:KEPT_W];
  end

  // Round half up to the output code; no product reaches the ends of the code range
  reg [COMP_W-1:0] s0_reg;
  reg [COMP_W-1:0] s1_reg;
  reg [COMP_W-1:0] s2_reg;

  always @(posedge aclk) begin
    s0_reg <= total_kept_reg[KEPT_W-1:1] + {{COMP_W - 1{1'b0}}, total_kept_reg[0]};
    s1_reg <= linear_0_kept_reg[KEPT_W-1:1] + {{COMP_W - 1{1'b0}}, linear_0_kept_reg[0]};
    s2_reg <= linear_45_kept_reg[KEPT_W-1:1] + {{COMP_W - 1{1'b0}}, linear_45_kept_reg[0]};
  end

  assign m_s0 = s0_reg;
  assign m_s1 = s1_reg;
  assign m_s2 = s2_reg;

endmodule
