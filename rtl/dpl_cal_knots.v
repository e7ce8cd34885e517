// Calibration knot memories

`include "dpl_defs.vh"

module dpl_cal_knots (
    input  wire                       aclk,
    input  wire                       aresetn,
    input  wire                       wr_en,
    input  wire                       wr_bank,
    input  wire [`DPL_KNOT_IDX_W-1:0] wr_knot,
    input  wire [    `DPL_KNOT_W-1:0] wr_data,
    input  wire                       rd_en,
    input  wire                       rd_bank,
    input  wire [                9:0] rd_even_addr,
    input  wire [                9:0] rd_odd_addr,
    output wire [    `DPL_KNOT_W-1:0] rd_even_data,
    output wire [    `DPL_KNOT_W-1:0] rd_odd_data
);

  localparam KNOTS = `DPL_KNOTS_MAX;
  localparam IDX_W = `DPL_KNOT_IDX_W;
  localparam KNOT_W = `DPL_KNOT_W;
  localparam EVEN_DEPTH = ((KNOTS + 1) / 2) * KNOTS;
  localparam ODD_DEPTH = (KNOTS / 2) * KNOTS;
  localparam ADDR_W = 10;
  localparam ROW_W = 6;
  localparam PRODUCT_W = IDX_W + 11;

  // One over the knot row length, 2^16 / 33 rounded up, exact below 2^15
  localparam [10:0] ROW_RECIP = 11'd1986;
  localparam [IDX_W-1:0] KNOT_COUNT = KNOTS * KNOTS;

  reg                  wr_valid_reg;
  reg                  wr_bank_reg;
  reg  [   ADDR_W-1:0] wr_knot_reg;
  reg  [   KNOT_W-1:0] wr_data_reg;
  reg  [    ROW_W-1:0] wr_row_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] row_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    ROW_W-1:0] wr_row_half;
  wire [   ADDR_W-1:0] wr_addr;
  wire [   KNOT_W-1:0] even_data    [0:1];
  wire [   KNOT_W-1:0] odd_data     [0:1];

  // Register the table write
  always @(posedge aclk) begin
    if (!aresetn) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= wr_en && (wr_knot < KNOT_COUNT);
    end
  end

  always @(posedge aclk) begin
    if (wr_en) begin
      wr_bank_reg <= wr_bank;
      wr_knot_reg <= wr_knot[ADDR_W-1:0];
      wr_data_reg <= wr_data;
      wr_row_reg  <= row_product[16+:ROW_W];
    end
  end

  // Split the knot index into its row and the word within the row memory
  assign row_product = {{11{1'b0}}, wr_knot} * {{IDX_W{1'b0}}, ROW_RECIP};
  assign wr_row_half = (wr_row_reg + 1'b1) >> 1;
  assign wr_addr      = wr_knot_reg - {wr_row_half[ADDR_W-6:0], 5'b00000}
      - {{(ADDR_W - ROW_W) {1'b0}}, wr_row_half};

  // Two banks of even and odd knot rows
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire wr_hit;
      wire rd_hit;
      wire even_wr;
      wire odd_wr;

      assign wr_hit  = wr_valid_reg && (wr_bank_reg == bank);
      assign rd_hit  = rd_en && (rd_bank == bank);
      assign even_wr = wr_hit && !wr_row_reg[0];
      assign odd_wr  = wr_hit && wr_row_reg[0];

      dpl_sram_sp #(
          .DEPTH (EVEN_DEPTH),
          .WIDTH (KNOT_W),
          .ADDR_W(ADDR_W)
      ) u_even (
          .clk  (aclk),
          .en   (even_wr || rd_hit),
          .we   (even_wr),
          .addr (even_wr ? wr_addr : rd_even_addr),
          .wdata(wr_data_reg),
          .rdata(even_data[bank])
      );

      dpl_sram_sp #(
          .DEPTH (ODD_DEPTH),
          .WIDTH (KNOT_W),
          .ADDR_W(ADDR_W)
      ) u_odd (
          .clk  (aclk),
          .en   (odd_wr || rd_hit),
          .we   (odd_wr),
          .addr (odd_wr ? wr_addr : rd_odd_addr),
          .wdata(wr_data_reg),
          .rdata(odd_data[bank])
      );
    end
  endgenerate

  // Select the bank read last cycle
  reg rd_bank_reg;

  always @(posedge aclk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_bank;
    end
  end

  assign rd_even_data = even_data[rd_bank_reg];
  assign rd_odd_data  = odd_data[rd_bank_reg];

endmodule
