// Calibration segment arithmetic, one coefficient

`include "dpl_defs.vh"

module dpl_cal_coef #(
    parameter [`DPL_COEF_W-1:0] IDEAL   = {`DPL_COEF_W{1'b0}},
    parameter                   RECIP_W = 17,
    parameter                   FY_W    = 15,
    parameter                   OFF_W   = 8,
    parameter                   ACC_W   = 28,
    parameter                   STEP_W  = 23
) (
    input  wire                   aclk,
    input  wire                   bypass,
    input  wire                   half,
    input  wire [    RECIP_W-1:0] recip,
    input  wire                   knot_odd,
    input  wire                   knot_clamp,
    input  wire [`DPL_COEF_W-1:0] even_word,
    input  wire [`DPL_COEF_W-1:0] odd_word,
    input  wire [       FY_W-1:0] fy,
    input  wire                   column_valid,
    input  wire [      OFF_W-1:0] offset,
    input  wire                   offset_negate,
    output wire [      ACC_W-1:0] seed,
    output wire [     STEP_W-1:0] step,
    output wire [     STEP_W+1:0] step3
);

  localparam COEF_W = `DPL_COEF_W;
  localparam DIFF_W = COEF_W + 1;
  localparam FY_LOW_W = 8;
  localparam FY_HIGH_W = FY_W - FY_LOW_W;
  localparam PRODUCT_HIGH_W = DIFF_W + FY_HIGH_W + 1;
  localparam PRODUCT_LOW_W = DIFF_W + FY_LOW_W + 1;
  localparam PRODUCT_W = DIFF_W + FY_W + 1;
  localparam BIAS_SHIFT = 15;
  localparam BIAS_W = COEF_W + BIAS_SHIFT;
  localparam COLUMN_SUM_W = PRODUCT_W + 1;
  localparam COLUMN_SHIFT = 13;
  localparam COLUMN_W = COEF_W + 2;
  localparam DELTA_W = COLUMN_W + 1;
  localparam RECIP_LOW_W = 8;
  localparam RECIP_HIGH_W = RECIP_W - RECIP_LOW_W;
  localparam HIGH_W = DELTA_W + RECIP_HIGH_W + 1;
  localparam LOW_W = DELTA_W + RECIP_LOW_W + 1;
  localparam SLOPE_SUM_W = HIGH_W + RECIP_LOW_W + 1;
  localparam SLOPE_SHIFT = 13;
  localparam SLOPE_W = STEP_W - 1;
  localparam OFFSET_PRODUCT_W = OFF_W + SLOPE_W;
  localparam SEED_SHIFT = 8;

  // Low bits of the top knot term: 2^14 biases the column by half a
  // coefficient step, and 2^12 rounds the interpolation
  localparam [BIAS_SHIFT-1:0] BIAS_LOW = 15'h5000;

  reg         [         RECIP_W-1:0] recip_reg;
  reg         [            FY_W-1:0] fy_reg;
  reg signed  [          COEF_W-1:0] knot_top_reg;
  reg signed  [          COEF_W-1:0] knot_bottom_reg;
  reg signed  [          DIFF_W-1:0] difference_reg;
  reg signed  [          BIAS_W-1:0] bias3_reg;
  reg signed  [  PRODUCT_HIGH_W-1:0] product_high_reg;
  reg signed  [   PRODUCT_LOW_W-1:0] product_low_reg;
  reg signed  [          BIAS_W-1:0] bias4_reg;
  reg signed  [        COLUMN_W-1:0] column_reg;
  reg signed  [        COLUMN_W-1:0] column_prev_reg;
  reg signed  [         DELTA_W-1:0] delta_reg;
  reg signed  [        COLUMN_W-1:0] base6_reg;
  reg signed  [          HIGH_W-1:0] high_reg;
  reg signed  [           LOW_W-1:0] low_reg;
  reg signed  [        COLUMN_W-1:0] base7_reg;
  reg signed  [         SLOPE_W-1:0] slope_reg;
  reg signed  [        COLUMN_W-1:0] base8_reg;
  reg         [           OFF_W-1:0] offset8_reg;
  reg                                negate8_reg;
  // The offset product stays below 2^27
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [OFFSET_PRODUCT_W-1:0] offset_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                                negate9_reg;
  reg signed  [          STEP_W-1:0] step9_reg;
  reg signed  [        COLUMN_W-1:0] base9_reg;
  reg signed  [           ACC_W-1:0] seed_reg;
  reg signed  [          STEP_W-1:0] step10_reg;
  reg signed  [          STEP_W+1:0] step3_reg;

  wire signed [          COEF_W-1:0] row_top;
  wire signed [          COEF_W-1:0] row_bottom;
  wire signed [          COEF_W-1:0] knot_top;
  wire signed [          COEF_W-1:0] knot_bottom;
  wire signed [           ACC_W-1:0] base_acc;
  wire signed [           ACC_W-1:0] offset_acc;
  // Only the bits from the binary point up are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [    COLUMN_SUM_W-1:0] column_sum;
  wire signed [     SLOPE_SUM_W-1:0] slope_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep a copy of the frame's reciprocal, so no register drives every multiplier.
  // The reciprocal is stable from the frame's first cycle.
  always @(posedge aclk) begin
    recip_reg <= recip;
  end

  // Pick the cell's top and bottom knot, or the ideal matrix
  assign row_top     = knot_odd ? $signed(odd_word) : $signed(even_word);
  assign row_bottom  = knot_odd ? $signed(even_word) : $signed(odd_word);
  assign knot_top    = bypass ? $signed(IDEAL) : row_top;
  assign knot_bottom = (bypass || knot_clamp) ? knot_top : row_bottom;

  always @(posedge aclk) begin
    knot_top_reg    <= knot_top;
    knot_bottom_reg <= knot_bottom;
  end

  // Take the vertical difference and the biased top knot
  always @(posedge aclk) begin
    fy_reg         <= fy;
    difference_reg <= knot_bottom_reg - knot_top_reg;
    bias3_reg      <= $signed({knot_top_reg, BIAS_LOW});
  end

  // Scale the difference by each half of the vertical fraction
  always @(posedge aclk) begin
    product_high_reg <= difference_reg * $signed({1'b0, fy_reg[FY_W-1:FY_LOW_W]});
    product_low_reg  <= difference_reg * $signed({1'b0, fy_reg[FY_LOW_W-1:0]});
    bias4_reg        <= bias3_reg;
  end

  // Interpolate the knot column
  assign column_sum = $signed(
      {{(COLUMN_SUM_W - PRODUCT_HIGH_W - FY_LOW_W) {product_high_reg[PRODUCT_HIGH_W-1]}},
       product_high_reg, {FY_LOW_W{1'b0}}}
  ) + $signed(
      {{(COLUMN_SUM_W - PRODUCT_LOW_W) {product_low_reg[PRODUCT_LOW_W-1]}}, product_low_reg}
  ) + $signed(
      {{(COLUMN_SUM_W - BIAS_W) {bias4_reg[BIAS_W-1]}}, bias4_reg}
  );

  always @(posedge aclk) begin
    column_reg <= $signed(column_sum[COLUMN_SHIFT+:COLUMN_W]);
    if (column_valid) begin
      column_prev_reg <= column_reg;
    end
  end

  // Difference to the next column
  always @(posedge aclk) begin
    delta_reg <= column_reg - column_prev_reg;
    base6_reg <= column_prev_reg;
  end

  // Multiply by the reciprocal in two halves to keep each product small
  always @(posedge aclk) begin
    high_reg <= delta_reg * $signed(
        {{(DELTA_W - RECIP_HIGH_W) {1'b0}}, recip_reg[RECIP_W-1:RECIP_LOW_W]}
    );
    low_reg <= delta_reg * $signed({{(DELTA_W - RECIP_LOW_W) {1'b0}}, recip_reg[RECIP_LOW_W-1:0]});
    base7_reg <= base6_reg;
  end

  assign slope_sum = $signed(
      {high_reg[HIGH_W-1], high_reg, {RECIP_LOW_W{1'b0}}}
  ) + $signed(
      {{(SLOPE_SUM_W - LOW_W) {low_reg[LOW_W-1]}}, low_reg}
  );

  always @(posedge aclk) begin
    slope_reg   <= $signed(slope_sum[SLOPE_SHIFT+:SLOPE_W]);
    base8_reg   <= base7_reg;
    offset8_reg <= offset;
    negate8_reg <= offset_negate;
  end

  // Move the start to the first lane of its beat
  always @(posedge aclk) begin
    offset_product_reg <= $signed({{(SLOPE_W - OFF_W) {1'b0}}, offset8_reg}) * slope_reg;
    negate9_reg        <= negate8_reg;
    step9_reg          <= $signed(half ? {slope_reg, 1'b0} : {slope_reg[SLOPE_W-1], slope_reg});
    base9_reg          <= base8_reg;
  end

  assign offset_acc = $signed(offset_product_reg[ACC_W-1:0]);
  assign base_acc = $signed(
      {{(ACC_W - COLUMN_W - SEED_SHIFT) {base9_reg[COLUMN_W-1]}}, base9_reg, {SEED_SHIFT{1'b0}}}
  );

  always @(posedge aclk) begin
    seed_reg <= negate9_reg ? base_acc - offset_acc : base_acc + offset_acc;
    step10_reg <= step9_reg;
    step3_reg <= $signed(
        {step9_reg[STEP_W-1], step9_reg, 1'b0}
    ) + $signed(
        {{2{step9_reg[STEP_W-1]}}, step9_reg}
    );
  end

  assign seed  = $unsigned(seed_reg);
  assign step  = $unsigned(step10_reg);
  assign step3 = $unsigned(step3_reg);

endmodule
