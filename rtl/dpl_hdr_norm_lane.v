// HDR normalization lane

`include "dpl_hdr_defs.vh"

module dpl_hdr_norm_lane (
    input wire aclk,

    // Stage enables
    input wire load_in,
    input wire load_product,
    input wire load_round,
    input wire load_out,

    input wire [  `DPL_HDR_GAIN_W-1:0] gain,
    input wire [`DPL_HDR_NOISES_W-1:0] noise_levels,

    input wire                       pad,
    input wire [`DPL_HDR_CELL_W-1:0] cell_data,

    // Bit 31 of a state word carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DPL_HDR_STATE_W-1:0] state,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire [`DPL_HDR_SMP_W-1:0] sample
);

  localparam PIX_W = `DPL_HDR_PIX_W;
  localparam LEVEL_W = `DPL_HDR_LEVEL_W;
  localparam NOISE_W = `DPL_HDR_NOISE_W;
  localparam GAIN_W = `DPL_HDR_GAIN_W;
  localparam VAL_W = `DPL_HDR_VAL_W;
  localparam CONF_W = `DPL_HDR_CONF_W;
  localparam PRODUCT_W = PIX_W + GAIN_W;

  // y and t keep the four fraction bits of Q8.8 times an integer code
  localparam FRACTION = 4;
  localparam [PRODUCT_W-1:0] HALF = 1 << (FRACTION - 1);

  // Fields carried alongside the arithmetic
  localparam FIELDS_W = VAL_W + CONF_W + 1 + 1 + LEVEL_W + 1;

  wire    [    PIX_W-1:0] cell_x = cell_data[`DPL_HDR_CELL_X_LSB+:PIX_W];
  wire    [  LEVEL_W-1:0] cell_level = cell_data[`DPL_HDR_CELL_LEVEL_LSB+:LEVEL_W];
  wire                    cell_clip = cell_data[`DPL_HDR_CELL_CLIP];
  wire    [    VAL_W-1:0] state_v = state[`DPL_HDR_STATE_V_LSB+:VAL_W];
  wire    [   CONF_W-1:0] state_c = state[`DPL_HDR_STATE_C_LSB+:CONF_W];
  wire                    state_b = state[`DPL_HDR_STATE_B];

  // Only a real sample joined with an estimate takes part in the motion test
  wire                    live = !pad && (state_c != {CONF_W{1'b0}});

  reg     [  NOISE_W-1:0] noise;

  reg     [    PIX_W-1:0] x_reg;
  reg     [  NOISE_W-1:0] noise_reg;
  reg     [ FIELDS_W-1:0] fields_in_reg;
  reg     [PRODUCT_W-1:0] y_product_reg;
  reg     [PRODUCT_W-1:0] t_product_reg;
  reg     [ FIELDS_W-1:0] fields_product_reg;
  reg     [    VAL_W-1:0] y_reg;
  reg     [    VAL_W-1:0] t_reg;
  reg     [ FIELDS_W-1:0] fields_round_reg;
  reg     [    VAL_W-1:0] y_out_reg;
  reg     [    VAL_W-1:0] d_out_reg;
  reg     [    VAL_W-1:0] t_out_reg;
  reg     [ FIELDS_W-2:0] fields_out_reg;

  // The fraction bits below 20.4 are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [PRODUCT_W-1:0] y_rounded;
  wire    [PRODUCT_W-1:0] t_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    VAL_W-1:0] round_v;
  wire                    round_clip;
  wire                    round_live;
  wire    [      VAL_W:0] rise;
  wire    [    VAL_W-1:0] fall;
  wire    [    VAL_W-1:0] distance;

  // Look up the noise of the level
  integer                 level;
  always @(*) begin
    noise = noise_levels[NOISE_W-1:0];
    for (level = 1; level < `DPL_HDR_LEVELS; level = level + 1) begin
      if (cell_level == level[LEVEL_W-1:0]) begin
        noise = noise_levels[level*NOISE_W+:NOISE_W];
      end
    end
  end

  // Register the cell with its state
  always @(posedge aclk) begin
    if (load_in) begin
      x_reg         <= cell_x;
      noise_reg     <= noise;
      fields_in_reg <= {live, cell_level, cell_clip, state_b, state_c, state_v};
    end
  end

  // Gain products
  always @(posedge aclk) begin
    if (load_product) begin
      y_product_reg      <= x_reg * gain;
      t_product_reg      <= noise_reg * gain;
      fields_product_reg <= fields_in_reg;
    end
  end

  // Round to 20.4
  assign y_rounded = y_product_reg + HALF;
  assign t_rounded = t_product_reg + HALF;

  always @(posedge aclk) begin
    if (load_round) begin
      y_reg <= y_rounded[FRACTION+:VAL_W];
      t_reg <= fields_product_reg[FIELDS_W-1] ? t_rounded[FRACTION+:VAL_W] : {VAL_W{1'b0}};
      fields_round_reg <= fields_product_reg;
    end
  end

  // Distance from the estimate. A clipped sample below the estimate says nothing.
  assign round_v = fields_round_reg[VAL_W-1:0];
  assign round_clip = fields_round_reg[VAL_W+CONF_W+1];
  assign round_live = fields_round_reg[FIELDS_W-1];
  assign rise = {1'b0, y_reg} - {1'b0, round_v};
  assign fall = round_v - y_reg;
  assign distance = !rise[VAL_W] ? rise[VAL_W-1:0] : round_clip ? {VAL_W{1'b0}} : fall;

  always @(posedge aclk) begin
    if (load_out) begin
      y_out_reg      <= y_reg;
      d_out_reg      <= round_live ? distance : {VAL_W{1'b0}};
      t_out_reg      <= t_reg;
      fields_out_reg <= fields_round_reg[FIELDS_W-2:0];
    end
  end

  // Sample: y, V, C, B, clipped, level, d, t
  assign sample = {t_out_reg, d_out_reg, fields_out_reg, y_out_reg};

endmodule
