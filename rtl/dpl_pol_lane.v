// Polarization descriptor lane

`include "dpl_defs.vh"

module dpl_pol_lane #(
    parameter ITER = 15
) (
    input  wire                   aclk,
    input  wire [           17:0] act_pol_floor,
    input  wire [ `DPL_STK_W-1:0] s_s0,
    input  wire [ `DPL_STK_W-1:0] s_s1,
    input  wire [ `DPL_STK_W-1:0] s_s2,
    input  wire                   s_sat,
    input  wire                   s_pad,
    output wire [ `DPL_STK_W-1:0] m_s0,
    output wire [ `DPL_STK_W-1:0] m_s1,
    output wire [ `DPL_STK_W-1:0] m_s2,
    output reg  [`DPL_DOLP_W-1:0] m_dolp,
    output reg  [`DPL_AOLP_W-1:0] m_aolp,
    output reg                    m_clamp,
    output reg                    m_floor,
    output reg                    m_sat,
    output reg                    m_pad
);

  localparam STK_W = `DPL_STK_W;
  localparam S0_W = STK_W - 1;
  localparam SHIFT_W = 5;
  localparam NORM_W = 16;
  localparam GUARD = 3;
  localparam CORDIC_W = 22;
  localparam ANGLE_W = 20;
  localparam [ANGLE_W-1:0] ANGLE_ROUND = 1 << (ANGLE_W - 17);
  localparam MAG_W = 16;
  localparam MAG_SHIFT = NORM_W + GUARD - 14;
  localparam [CORDIC_W-1:0] MAG_ROUND = 1 << (MAG_SHIFT - 1);
  localparam [MAG_W-1:0] INV_GAIN = 16'd39797;
  localparam RECIP_W = 16;
  localparam RECIP_STAGES = 6;
  localparam GAIN_SHIFT = 15;
  localparam [31:0] GAIN_ROUND = 1 << (GAIN_SHIFT - 1);
  localparam PRODUCT_W = 32;
  localparam SCALED_W = PRODUCT_W - 12;
  localparam [SCALED_W-1:0] SCALED_ONE = 1 << (`DPL_DOLP_W + 1);
  localparam DOLP_W = `DPL_DOLP_W;
  localparam AOLP_W = `DPL_AOLP_W;
  localparam [DOLP_W-1:0] DOLP_ONE = {DOLP_W{1'b1}};
  localparam [AOLP_W-1:0] AOLP_INVALID = `DPL_AOLP16_INVALID;
  localparam [AOLP_W-1:0] AOLP_LAST = AOLP_INVALID - 1'b1;

  // Stage times: fold 1, count 2, normalize 3, CORDIC 3 + ITER, then four
  // arithmetic stages and the output register
  localparam CORDIC_DONE = 3 + ITER;
  localparam LATENCY = CORDIC_DONE + 5;

  // Count leading zeros, saturating at width - 1
  function [SHIFT_W-1:0] leading_zeros;
    input [STK_W-1:0] value;
    input integer width;
    integer bit_index;
    begin
      leading_zeros = width[SHIFT_W-1:0] - 1'b1;
      for (bit_index = 1; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = width[SHIFT_W-1:0] - 1'b1 - bit_index[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  // Fold into the first quadrant and compare with the floor
  wire [STK_W-1:0] mag1_next = s_s1[STK_W-1] ? -s_s1 : s_s1;
  wire [STK_W-1:0] mag2_next = s_s2[STK_W-1] ? -s_s2 : s_s2;
  wire below_next = $signed(s_s0) <= $signed({1'b0, act_pol_floor});

  reg [STK_W-1:0] fold_mag1_reg;
  reg [STK_W-1:0] fold_mag2_reg;
  reg [S0_W-1:0] fold_s0_reg;
  always @(posedge aclk) begin
    fold_mag1_reg <= mag1_next;
    fold_mag2_reg <= mag2_next;
    fold_s0_reg   <= s_s0[S0_W-1:0];
  end

  // Count the normalizing shifts
  wire [STK_W-1:0] vector_bits = fold_mag1_reg | fold_mag2_reg;

  reg [STK_W-1:0] count_mag1_reg;
  reg [STK_W-1:0] count_mag2_reg;
  reg [S0_W-1:0] count_s0_reg;
  reg [SHIFT_W-1:0] count_vector_reg;
  reg [SHIFT_W-1:0] count_s0_shift_reg;
  reg count_zero_reg;
  always @(posedge aclk) begin
    count_mag1_reg     <= fold_mag1_reg;
    count_mag2_reg     <= fold_mag2_reg;
    count_s0_reg       <= fold_s0_reg;
    count_vector_reg   <= leading_zeros(vector_bits, STK_W);
    count_s0_shift_reg <= leading_zeros({1'b0, fold_s0_reg}, S0_W);
    count_zero_reg     <= ~|vector_bits;
  end

  // Normalize the vector and s0
  wire [STK_W-1:0] norm1 = count_mag1_reg << count_vector_reg;
  wire [STK_W-1:0] norm2 = count_mag2_reg << count_vector_reg;
  wire [ S0_W-1:0] norm_s0_next = count_s0_reg << count_s0_shift_reg;

  localparam [CORDIC_W-NORM_W-GUARD-1:0] HEAD = 0;
  localparam [GUARD-1:0] TAIL = 0;

  reg signed [CORDIC_W-1:0] norm_x_reg;
  reg signed [CORDIC_W-1:0] norm_y_reg;
  reg [S0_W-1:0] norm_s0_reg;
  reg norm_big_reg;
  reg [SHIFT_W-1:0] norm_shift_reg;
  always @(posedge aclk) begin
    norm_x_reg <= $signed({HEAD, norm1[STK_W-1-:NORM_W], TAIL});
    norm_y_reg <= $signed({HEAD, norm2[STK_W-1-:NORM_W], TAIL});
    norm_s0_reg <= norm_s0_next;
    norm_big_reg <= count_vector_reg < count_s0_shift_reg;
    norm_shift_reg <= count_vector_reg - count_s0_shift_reg;
  end

  // Magnitude and angle
  wire signed [CORDIC_W-1:0] cordic_x;
  wire [ANGLE_W-1:0] cordic_z;
  dpl_pol_cordic #(
      .ITER   (ITER),
      .WIDTH  (CORDIC_W),
      .ANGLE_W(ANGLE_W)
  ) u_cordic (
      .aclk(aclk),
      .s_x (norm_x_reg),
      .s_y (norm_y_reg),
      .m_x (cordic_x),
      .m_z (cordic_z)
  );

  // Reciprocal of s0, timed to meet the gained magnitude
  wire [S0_W-1:0] recip_norm;
  dpl_pol_delay #(
      .WIDTH(S0_W),
      .DEPTH(ITER + 2 - RECIP_STAGES)
  ) u_recip_delay (
      .aclk  (aclk),
      .s_data(norm_s0_reg),
      .m_data(recip_norm)
  );

  wire [RECIP_W-1:0] recip;
  dpl_pol_recip u_recip (
      .aclk   (aclk),
      .s_norm (recip_norm),
      .m_recip(recip)
  );

  // Side bands
  wire neg1_late;
  wire neg2_late;
  dpl_pol_delay #(
      .WIDTH(2),
      .DEPTH(CORDIC_DONE)
  ) u_sign_delay (
      .aclk  (aclk),
      .s_data({s_s2[STK_W-1], s_s1[STK_W-1]}),
      .m_data({neg2_late, neg1_late})
  );

  wire zero_late;
  dpl_pol_delay #(
      .WIDTH(1),
      .DEPTH(CORDIC_DONE - 2)
  ) u_zero_delay (
      .aclk  (aclk),
      .s_data(count_zero_reg),
      .m_data(zero_late)
  );

  wire big_late;
  wire [SHIFT_W-1:0] shift_late;
  dpl_pol_delay #(
      .WIDTH(SHIFT_W + 1),
      .DEPTH(ITER + 3)
  ) u_shift_delay (
      .aclk  (aclk),
      .s_data({norm_big_reg, norm_shift_reg}),
      .m_data({big_late, shift_late})
  );

  wire sat_late;
  wire pad_late;
  wire below_late;
  dpl_pol_delay #(
      .WIDTH(3),
      .DEPTH(LATENCY - 1)
  ) u_flag_delay (
      .aclk  (aclk),
      .s_data({s_sat, s_pad, below_next}),
      .m_data({sat_late, pad_late, below_late})
  );

  // Zero the Stokes values of pad pixels
  wire [3*STK_W-1:0] stokes_next = s_pad ? {(3 * STK_W) {1'b0}} : {s_s2, s_s1, s_s0};
  dpl_pol_delay #(
      .WIDTH(3 * STK_W),
      .DEPTH(LATENCY)
  ) u_stokes_delay (
      .aclk  (aclk),
      .s_data(stokes_next),
      .m_data({m_s2, m_s1, m_s0})
  );

  // Unfold the angle and round it to AoLP16
  // Negating z and adding half a turn are both exact modulo one turn, so
  // the rounding constant and the negation's carry share one adder.
  wire negate = neg1_late ^ neg2_late;
  wire [ANGLE_W-1:0] angle_sum = (negate ? ~cordic_z : cordic_z) + ANGLE_ROUND +
      {{(ANGLE_W - 1) {1'b0}}, negate};
  wire [ANGLE_W-1:0] angle_turns = angle_sum ^ {neg1_late, {(ANGLE_W - 1) {1'b0}}};

  // Round the magnitude
  wire [CORDIC_W-1:0] mag_sum = $unsigned(cordic_x) + MAG_ROUND;

  reg [AOLP_W-1:0] unfold_aolp_reg;
  reg [MAG_W-1:0] unfold_mag_reg;
  always @(posedge aclk) begin
    unfold_aolp_reg <= zero_late ? {AOLP_W{1'b0}} : angle_turns[ANGLE_W-1-:AOLP_W];
    unfold_mag_reg  <= mag_sum[MAG_SHIFT+:MAG_W];
  end

  // Remove the CORDIC gain
  wire [31:0] gain_product = unfold_mag_reg * INV_GAIN + GAIN_ROUND;

  reg [RECIP_W-1:0] gain_mag_reg;
  reg [AOLP_W-1:0] gain_aolp_reg;
  always @(posedge aclk) begin
    gain_mag_reg  <= gain_product[GAIN_SHIFT+:RECIP_W];
    gain_aolp_reg <= (unfold_aolp_reg == AOLP_INVALID) ? AOLP_LAST : unfold_aolp_reg;
  end

  // Multiply by the reciprocal
  wire [PRODUCT_W-1:0] product_full = gain_mag_reg * recip;

  reg [SCALED_W-1:0] product_reg;
  reg [AOLP_W-1:0] product_aolp_reg;
  always @(posedge aclk) begin
    product_reg      <= product_full[PRODUCT_W-1-:SCALED_W];
    product_aolp_reg <= gain_aolp_reg;
  end

  // Align to DoLP with 17 fraction bits
  reg [SCALED_W-1:0] scaled_reg;
  reg scaled_big_reg;
  reg [AOLP_W-1:0] scaled_aolp_reg;
  always @(posedge aclk) begin
    scaled_reg      <= product_reg >> shift_late;
    scaled_big_reg  <= big_late;
    scaled_aolp_reg <= product_aolp_reg;
  end

  // Round, clamp and apply the floor and pad rules
  wire over_one = scaled_reg > SCALED_ONE;
  wire clamp_next = scaled_big_reg | over_one;
  wire [SCALED_W-1:0] dolp_sum = scaled_reg + 1'b1;
  wire dolp_full = |dolp_sum[SCALED_W-1:DOLP_W+1];
  wire invalid = below_late | pad_late;

  always @(posedge aclk) begin
    if (invalid) begin
      m_dolp <= {DOLP_W{1'b0}};
    end else if (clamp_next || dolp_full) begin
      m_dolp <= DOLP_ONE;
    end else begin
      m_dolp <= dolp_sum[DOLP_W:1];
    end
    m_aolp  <= invalid ? AOLP_INVALID : scaled_aolp_reg;
    m_clamp <= clamp_next & ~invalid;
    m_floor <= below_late & ~pad_late;
    m_sat   <= sat_late;
    m_pad   <= pad_late;
  end

  // Bits dropped by truncation and rounding
  wire unused_bits = &{
    1'b0,
    norm1[STK_W-NORM_W-1:0],
    norm2[STK_W-NORM_W-1:0],
    angle_turns[ANGLE_W-AOLP_W-1:0],
    mag_sum[CORDIC_W-1],
    mag_sum[MAG_SHIFT-1:0],
    gain_product[31],
    gain_product[GAIN_SHIFT-1:0],
    product_full[PRODUCT_W-SCALED_W-1:0],
    dolp_sum[0]
  };

endmodule
