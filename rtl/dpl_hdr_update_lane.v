// HDR merge and output code lane

`include "dpl_hdr_defs.vh"

module dpl_hdr_update_lane (
    input wire aclk,

    // Stage enables
    input wire load_in,
    input wire load_product,
    input wire load_partial,
    input wire load_delta,
    input wire load_state,
    input wire load_out,

    // Frame settings
    input wire                                         keep,
    input wire [`DPL_HDR_LEVELS*`DPL_HDR_WEIGHT_W-1:0] weights,
    input wire [                  `DPL_HDR_CONF_W-1:0] cmax,
    input wire [                 `DPL_HDR_SHIFT_W-1:0] out_shift,
    input wire                                         out_wide,

    input wire [`DPL_HDR_DEC_W-1:0] decided,

    output wire [`DPL_HDR_OUT_PIX_W-1:0] pixel,
    output wire [  `DPL_HDR_STATE_W-1:0] state
);

  localparam VAL_W = `DPL_HDR_VAL_W;
  localparam DIFF_W = `DPL_HDR_DIFF_W;
  localparam CONF_W = `DPL_HDR_CONF_W;
  localparam LEVEL_W = `DPL_HDR_LEVEL_W;
  localparam WEIGHT_W = `DPL_HDR_WEIGHT_W;
  localparam RECIP_W = `DPL_HDR_RECIP_W;
  localparam RECIP_SHIFT = `DPL_HDR_RECIP_SHIFT;
  localparam PIX_W = `DPL_HDR_OUT_PIX_W;
  localparam SUM_W = CONF_W + 1;

  // The 25x17 update product is split at bit 9 of q over two stages
  localparam LOW_W = 9;
  localparam HIGH_W = RECIP_W - LOW_W;
  localparam LOW_PRODUCT_W = DIFF_W + LOW_W + 1;
  localparam HIGH_PRODUCT_W = DIFF_W + HIGH_W + 1;
  localparam TOTAL_W = DIFF_W + RECIP_W + 1;
  localparam [TOTAL_W-1:0] HALF = 1 << (RECIP_SHIFT - 1);

  // Output code: the value keeps four fraction bits beyond the shift
  localparam FRACTION = 4;
  localparam SCALED_W = VAL_W + 1 - FRACTION;
  localparam CODE_W = VAL_W - FRACTION;
  localparam [PIX_W-1:0] NARROW_MAX = 16'd4095;
  localparam [PIX_W-1:0] WIDE_MAX = 16'd65535;

  // Sources of the new value
  localparam [1:0] SEL_OLD = 2'd0;
  localparam [1:0] SEL_SAMPLE = 2'd1;
  localparam [1:0] SEL_DELTA = 2'd2;

  wire       [         VAL_W-1:0] in_y = decided[`DPL_HDR_SMP_Y_LSB+:VAL_W];
  wire       [         VAL_W-1:0] in_v = decided[`DPL_HDR_SMP_V_LSB+:VAL_W];
  wire       [        CONF_W-1:0] in_c = decided[`DPL_HDR_SMP_C_LSB+:CONF_W];
  wire                            in_b = decided[`DPL_HDR_SMP_B];
  wire                            in_clip = decided[`DPL_HDR_SMP_CLIP];
  wire       [       LEVEL_W-1:0] in_level = decided[`DPL_HDR_SMP_LEVEL_LSB+:LEVEL_W];
  wire                            in_moved = decided[`DPL_HDR_DEC_MOVED];

  reg        [      WEIGHT_W-1:0] weight;
  wire       [         SUM_W-1:0] sum;
  wire       [       RECIP_W-1:0] recip;
  wire       [        DIFF_W-1:0] diff;
  wire                            estimate;
  wire                            above;
  wire       [        CONF_W-1:0] weight_capped;
  wire       [        CONF_W-1:0] sum_capped;
  reg        [               1:0] select;
  reg        [        CONF_W-1:0] conf;
  reg                             bound;

  // Stage registers
  reg        [      WEIGHT_W-1:0] weight_reg;
  reg        [         SUM_W-1:0] sum_reg;
  reg        [        DIFF_W-1:0] diff_in_reg;
  reg        [         VAL_W-1:0] v_in_reg;
  reg        [         VAL_W-1:0] y_in_reg;
  reg        [               1:0] select_in_reg;
  reg        [        CONF_W-1:0] conf_in_reg;
  reg                             bound_in_reg;

  reg        [       RECIP_W-1:0] q_reg;
  reg        [        DIFF_W-1:0] diff_product_reg;
  reg        [         VAL_W-1:0] v_product_reg;
  reg        [         VAL_W-1:0] y_product_reg;
  reg        [               1:0] select_product_reg;
  reg        [        CONF_W-1:0] conf_product_reg;
  reg                             bound_product_reg;

  reg signed [ LOW_PRODUCT_W-1:0] low_reg;
  reg signed [HIGH_PRODUCT_W-1:0] high_reg;
  reg        [         VAL_W-1:0] v_partial_reg;
  reg        [         VAL_W-1:0] y_partial_reg;
  reg        [               1:0] select_partial_reg;
  reg        [        CONF_W-1:0] conf_partial_reg;
  reg                             bound_partial_reg;

  reg        [        DIFF_W-1:0] delta_reg;
  reg        [         VAL_W-1:0] v_delta_reg;
  reg        [         VAL_W-1:0] y_delta_reg;
  reg        [               1:0] select_delta_reg;
  reg        [        CONF_W-1:0] conf_delta_reg;
  reg                             bound_delta_reg;

  reg        [         VAL_W-1:0] v_state_reg;
  reg        [        CONF_W-1:0] c_state_reg;
  reg                             b_state_reg;

  reg        [         PIX_W-1:0] pixel_reg;
  reg        [         VAL_W-1:0] v_out_reg;
  reg        [        CONF_W-1:0] c_out_reg;
  reg                             b_out_reg;

  // Look up the weight of the level
  integer                         level;
  always @(*) begin
    weight = weights[WEIGHT_W-1:0];
    for (level = 1; level < `DPL_HDR_LEVELS; level = level + 1) begin
      if (in_level == level[LEVEL_W-1:0]) begin
        weight = weights[level*WEIGHT_W+:WEIGHT_W];
      end
    end
  end

  // Merged confidence
  assign sum = {1'b0, in_c} + {{(SUM_W - WEIGHT_W) {1'b0}}, weight};

  assign diff = {1'b0, in_y} - {1'b0, in_v};
  assign estimate = (in_c != {CONF_W{1'b0}});
  assign above = !diff[DIFF_W-1] && (diff != {DIFF_W{1'b0}});
  assign weight_capped = ({{(CONF_W - WEIGHT_W) {1'b0}}, weight} > cmax) ? cmax
      : {{(CONF_W - WEIGHT_W) {1'b0}}, weight};
  assign sum_capped = (sum > {1'b0, cmax}) ? cmax : sum[CONF_W-1:0];

  // Merge table
  always @(*) begin
    if (keep) begin
      select = SEL_OLD;
      conf   = in_c;
      bound  = in_b;
    end else if (!in_clip && estimate && !in_moved) begin
      select = SEL_DELTA;
      conf   = sum_capped;
      bound  = 1'b0;
    end else if (!in_clip) begin
      select = SEL_SAMPLE;
      conf   = weight_capped;
      bound  = 1'b0;
    end else if (estimate && !in_moved) begin
      select = SEL_OLD;
      conf   = in_c;
      bound  = 1'b0;
    end else if (!estimate && in_b) begin
      select = above ? SEL_SAMPLE : SEL_OLD;
      conf   = {CONF_W{1'b0}};
      bound  = 1'b1;
    end else begin
      select = SEL_SAMPLE;
      conf   = {CONF_W{1'b0}};
      bound  = 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (load_in) begin
      weight_reg    <= weight;
      sum_reg       <= sum;
      diff_in_reg   <= diff;
      v_in_reg      <= in_v;
      y_in_reg      <= in_y;
      select_in_reg <= select;
      conf_in_reg   <= conf;
      bound_in_reg  <= bound;
    end
  end

  // Weight times the reciprocal of the merged confidence. Only an estimate
  // uses q, and then q stays below 2^16.
  dpl_hdr_recip u_recip (
      .n    (sum_reg),
      .recip(recip)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WEIGHT_W+RECIP_W-1:0] q_full = weight_reg * recip;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (load_product) begin
      q_reg              <= q_full[RECIP_W-1:0];
      diff_product_reg   <= diff_in_reg;
      v_product_reg      <= v_in_reg;
      y_product_reg      <= y_in_reg;
      select_product_reg <= select_in_reg;
      conf_product_reg   <= conf_in_reg;
      bound_product_reg  <= bound_in_reg;
    end
  end

  // Partial products of the difference
  wire signed [DIFF_W-1:0] diff_signed = $signed(diff_product_reg);
  wire signed [LOW_W:0] q_low = $signed({1'b0, q_reg[LOW_W-1:0]});
  wire signed [HIGH_W:0] q_high = $signed({1'b0, q_reg[RECIP_W-1:LOW_W]});

  always @(posedge aclk) begin
    if (load_partial) begin
      low_reg            <= diff_signed * q_low;
      high_reg           <= diff_signed * q_high;
      v_partial_reg      <= v_product_reg;
      y_partial_reg      <= y_product_reg;
      select_partial_reg <= select_product_reg;
      conf_partial_reg   <= conf_product_reg;
      bound_partial_reg  <= bound_product_reg;
    end
  end

  // Sum the partial products and round at 2^16, toward minus infinity
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TOTAL_W-1:0] total = ({{(TOTAL_W - HIGH_PRODUCT_W) {high_reg[HIGH_PRODUCT_W-1]}},
      high_reg} << LOW_W) + {{(TOTAL_W - LOW_PRODUCT_W) {low_reg[LOW_PRODUCT_W-1]}}, low_reg}
      + HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (load_delta) begin
      delta_reg        <= total[RECIP_SHIFT+:DIFF_W];
      v_delta_reg      <= v_partial_reg;
      y_delta_reg      <= y_partial_reg;
      select_delta_reg <= select_partial_reg;
      conf_delta_reg   <= conf_partial_reg;
      bound_delta_reg  <= bound_partial_reg;
    end
  end

  // New value. V + delta lies between V and y, so it needs no clamp.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF_W-1:0] moved_value = {1'b0, v_delta_reg} + delta_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (load_state) begin
      case (select_delta_reg)
        SEL_SAMPLE: v_state_reg <= y_delta_reg;
        SEL_DELTA:  v_state_reg <= moved_value[VAL_W-1:0];
        default:    v_state_reg <= v_delta_reg;
      endcase
      c_state_reg <= conf_delta_reg;
      b_state_reg <= bound_delta_reg;
    end
  end

  // Output code: shift with round half up, clamp, and full scale for a lower
  // bound. The clamp is judged on the truncated code, in parallel with the
  // rounding increment, to keep the adder off the compare path.
  wire [SCALED_W-1:0] scaled = v_state_reg[VAL_W-1:FRACTION-1] >> out_shift;
  wire half_bit = scaled[0];
  wire [CODE_W-1:0] truncated = scaled[SCALED_W-1:1];
  wire [PIX_W-1:0] code = truncated[PIX_W-1:0] + {{(PIX_W - 1) {1'b0}}, half_bit};
  wire [PIX_W-1:0] code_max = out_wide ? WIDE_MAX : NARROW_MAX;
  wire [CODE_W-1:0] code_limit = {{(CODE_W - PIX_W) {1'b0}}, code_max};
  wire lower_bound = b_state_reg && (c_state_reg == {CONF_W{1'b0}});
  wire over = (truncated > code_limit) || ((truncated == code_limit) && half_bit);

  always @(posedge aclk) begin
    if (load_out) begin
      pixel_reg <= (lower_bound || over) ? code_max : code;
      v_out_reg <= v_state_reg;
      c_out_reg <= c_state_reg;
      b_out_reg <= b_state_reg;
    end
  end

  assign pixel = pixel_reg;
  assign state = {1'b0, b_out_reg, c_out_reg, v_out_reg};

endmodule
