// Calibration matrix product, one lane

`include "dpl_defs.vh"

module dpl_cal_lane (
    input  wire                      aclk,
    input  wire [  4*`DPL_INT_W-1:0] in_int,
    input  wire [12*`DPL_COEF_W-1:0] in_coef,
    output wire [    `DPL_STK_W-1:0] out_s0,
    output wire [    `DPL_STK_W-1:0] out_s1,
    output wire [    `DPL_STK_W-1:0] out_s2
);

  localparam INT_W = `DPL_INT_W;
  localparam COEF_W = `DPL_COEF_W;
  localparam STK_W = `DPL_STK_W;
  localparam HALF_W = INT_W / 2;
  localparam PARTIAL_W = HALF_W + 1 + COEF_W;
  localparam PRODUCT_W = INT_W + 1 + COEF_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam ROUND_W = SUM_W + 1;
  localparam SHIFT = `DPL_COEF_FRAC + `DPL_INT_FRAC - `DPL_STK_FRAC;
  localparam [ROUND_W-1:0] HALF = {{(ROUND_W - SHIFT) {1'b0}}, 1'b1, {(SHIFT - 1) {1'b0}}};

  reg signed [PARTIAL_W-1:0] high_reg   [0:11];
  reg signed [PARTIAL_W-1:0] low_reg    [0:11];
  reg signed [PRODUCT_W-1:0] product_reg[0:11];
  reg signed [    SUM_W-1:0] pair_reg   [ 0:5];
  reg signed [    SUM_W-1:0] total_reg  [ 0:2];
  reg        [    STK_W-1:0] stokes_reg [ 0:2];

  genvar c;
  genvar r;
  generate
    for (c = 0; c < 12; c = c + 1) begin : g_prod
      wire signed [  HALF_W:0] high_half;
      wire signed [  HALF_W:0] low_half;
      wire signed [COEF_W-1:0] coef;

      assign high_half = $signed({1'b0, in_int[(c%4)*INT_W+HALF_W+:HALF_W]});
      assign low_half  = $signed({1'b0, in_int[(c%4)*INT_W+:HALF_W]});
      assign coef      = $signed(in_coef[c*COEF_W+:COEF_W]);

      // Multiply the coefficient by each half of the intensity
      always @(posedge aclk) begin
        high_reg[c] <= high_half * coef;
        low_reg[c]  <= low_half * coef;
      end

      // Join the halves
      always @(posedge aclk) begin
        product_reg[c] <= $signed({high_reg[c], {HALF_W{1'b0}}}) +
            $signed({{HALF_W{low_reg[c][PARTIAL_W-1]}}, low_reg[c]});
      end
    end

    for (r = 0; r < 3; r = r + 1) begin : g_row
      // The bits below the code are dropped after rounding
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ROUND_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */

      // Add product pairs
      always @(posedge aclk) begin
        pair_reg[2*r]   <= product_reg[4*r] + product_reg[4*r+1];
        pair_reg[2*r+1] <= product_reg[4*r+2] + product_reg[4*r+3];
      end

      // Add the pair sums
      always @(posedge aclk) begin
        total_reg[r] <= pair_reg[2*r] + pair_reg[2*r+1];
      end

      // Round to the Stokes code. The sum of four products of a 14-bit code
      // and a Q2.14 coefficient stays below 2^31, so the result always fits.
      assign rounded = $signed({total_reg[r][SUM_W-1], total_reg[r]} + HALF);

      always @(posedge aclk) begin
        stokes_reg[r] <= rounded[SHIFT+:STK_W];
      end
    end
  endgenerate

  assign out_s0 = stokes_reg[0];
  assign out_s1 = stokes_reg[1];
  assign out_s2 = stokes_reg[2];

endmodule
