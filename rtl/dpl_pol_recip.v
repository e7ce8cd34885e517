// Reciprocal of the s0 mantissa

module dpl_pol_recip (
    input  wire        aclk,
    input  wire [17:0] s_norm,
    output reg  [15:0] m_recip
);

  localparam MANT_W = 16;
  localparam SEED_BITS = 7;
  localparam ERROR_W = 16;
  localparam ERROR_SHIFT = 8;
  localparam CORR_W = 33;
  localparam CORR_SHIFT = 31 - ERROR_SHIFT;
  localparam STEP_W = CORR_W - CORR_SHIFT;

  // Round the mantissa to Q1.15
  wire [18:0] mant_sum = {1'b0, s_norm} + 19'd2;
  reg [MANT_W-1:0] mant_reg;
  always @(posedge aclk) begin
    mant_reg <= mant_sum[18] ? {MANT_W{1'b1}} : mant_sum[17:2];
  end

  // Look up the seed
  wire [MANT_W-1:0] seed_next;
  dpl_pol_recip_rom u_rom (
      .addr(mant_reg[MANT_W-2-:SEED_BITS]),
      .data(seed_next)
  );

  reg [MANT_W-1:0] seed_reg;
  reg [MANT_W-1:0] mant_seed_reg;
  always @(posedge aclk) begin
    seed_reg      <= seed_next;
    mant_seed_reg <= mant_reg;
  end

  // Multiply mantissa by seed
  // The product is within 2^23 of 2^31 for every mantissa, so only its low
  // 24 bits are kept for the error.
  wire [31:0] check_full = mant_seed_reg * seed_reg;

  reg [23:0] check_reg;
  reg [MANT_W-1:0] seed_check_reg;
  always @(posedge aclk) begin
    check_reg      <= check_full[23:0];
    seed_check_reg <= seed_reg;
  end

  // Take the error from one
  wire [23:0] error_full = 24'd0 - check_reg;
  reg signed [ERROR_W-1:0] error_reg;
  reg [MANT_W-1:0] seed_error_reg;
  always @(posedge aclk) begin
    error_reg      <= $signed(error_full[23:ERROR_SHIFT]);
    seed_error_reg <= seed_check_reg;
  end

  // Scale the error by the seed
  localparam signed [CORR_W-1:0] CORR_ROUND = 1 << (CORR_SHIFT - 1);
  reg signed [CORR_W-1:0] corr_reg;
  reg [MANT_W-1:0] seed_corr_reg;
  always @(posedge aclk) begin
    corr_reg      <= $signed({1'b0, seed_error_reg}) * error_reg + CORR_ROUND;
    seed_corr_reg <= seed_error_reg;
  end

  // Correct the seed and saturate at one
  wire signed [STEP_W-1:0] corr_step = $signed(corr_reg[CORR_W-1:CORR_SHIFT]);
  wire signed [MANT_W+1:0] seed_wide = $signed({2'b00, seed_corr_reg});
  wire signed [MANT_W+1:0] step_wide = $signed(
      {{(MANT_W + 2 - STEP_W) {corr_step[STEP_W-1]}}, corr_step}
  );
  wire signed [MANT_W+1:0] recip_sum = seed_wide + step_wide;

  always @(posedge aclk) begin
    m_recip <= (|recip_sum[MANT_W+1:MANT_W]) ? {MANT_W{1'b1}} : recip_sum[MANT_W-1:0];
  end

  // Bits dropped by truncation
  wire unused_bits = &{
    1'b0, mant_sum[1:0], check_full[31:24], error_full[ERROR_SHIFT-1:0], corr_reg[CORR_SHIFT-1:0]
  };

endmodule
