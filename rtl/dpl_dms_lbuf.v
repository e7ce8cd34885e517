// Demosaic line buffers and window columns

module dpl_dms_lbuf #(
    parameter LANES    = 4,
    parameter CELL_W   = 14,
    parameter LB_ROWS  = 4,
    parameter WIN_ROWS = 5,
    parameter WIN_COLS = 8,
    parameter DEPTH    = 672,
    parameter ADDR_W   = 10
) (
    input  wire                                aclk,
    input  wire                                aresetn,
    input  wire                                s_valid,
    input  wire                                s_even,
    input  wire                                s_tail,
    input  wire                                s_rd_en,
    input  wire                                s_wr_en,
    input  wire [                  ADDR_W-1:0] s_addr,
    input  wire [            LANES*CELL_W-1:0] s_cells,
    output wire [WIN_ROWS*WIN_COLS*CELL_W-1:0] m_window
);

  // The window takes the input row and every stored row, so WIN_ROWS is LB_ROWS + 1
  localparam BEAT_W = LANES * CELL_W;
  localparam WORD_W = 2 * LB_ROWS * BEAT_W;
  localparam SIDE = (WIN_COLS - LANES) / 2;
  localparam SIDE_W = SIDE * CELL_W;

  wire [         WORD_W-1:0] rdata;
  wire [         WORD_W-1:0] wdata;
  wire [WIN_ROWS*BEAT_W-1:0] column;

  reg                        rd_pend_reg;
  reg  [ LB_ROWS*BEAT_W-1:0] even_reg;
  reg  [ LB_ROWS*BEAT_W-1:0] odd_reg;
  reg  [ LB_ROWS*BEAT_W-1:0] odd_hold_reg;
  reg  [ LB_ROWS*BEAT_W-1:0] tail_reg;
  reg  [WIN_ROWS*BEAT_W-1:0] col_new_reg;
  reg  [WIN_ROWS*BEAT_W-1:0] col_mid_reg;
  reg  [WIN_ROWS*SIDE_W-1:0] col_old_reg;

  // Line buffer rows stacked in one word, two beats to a word
  dpl_sram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (aclk),
      .en   (s_rd_en | s_wr_en),
      .we   (s_wr_en),
      .addr (s_addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Write back the finished pair with every row moved down one
  assign wdata = {column[0+:LB_ROWS*BEAT_W], col_new_reg[0+:LB_ROWS*BEAT_W]};

  // Capture the prefetched pair
  always @(posedge aclk) begin
    if (!aresetn) begin
      rd_pend_reg <= 1'b0;
    end else begin
      rd_pend_reg <= s_rd_en;
    end
  end

  always @(posedge aclk) begin
    if (rd_pend_reg) begin
      even_reg <= rdata[0+:LB_ROWS*BEAT_W];
      odd_reg  <= rdata[LB_ROWS*BEAT_W+:LB_ROWS*BEAT_W];
    end
  end

  // Hold the odd beat, because the next prefetch lands before it
  always @(posedge aclk) begin
    if (s_valid && s_even && !s_tail) begin
      odd_hold_reg <= odd_reg;
    end
  end

  // Form the column: the new row above the stored rows
  assign column[0+:BEAT_W] = s_cells;
  assign column[BEAT_W+:LB_ROWS*BEAT_W] = s_tail ? tail_reg : s_even ? even_reg : odd_hold_reg;

  // Keep the odd last beat of a line in flops
  always @(posedge aclk) begin
    if (s_valid && s_tail) begin
      tail_reg <= {tail_reg[0+:(LB_ROWS-1)*BEAT_W], s_cells};
    end
  end

  // Shift the window columns
  always @(posedge aclk) begin : p_shift
    integer r;
    if (s_valid) begin
      col_new_reg <= column;
      col_mid_reg <= col_new_reg;
      for (r = 0; r < WIN_ROWS; r = r + 1) begin
        col_old_reg[r*SIDE_W+:SIDE_W] <= col_mid_reg[r*BEAT_W+BEAT_W-SIDE_W+:SIDE_W];
      end
    end
  end

  // Window: two cells of the older beat, the center beat, two of the newer
  genvar row;
  genvar lane;
  generate
    for (row = 0; row < WIN_ROWS; row = row + 1) begin : g_row
      for (lane = 0; lane < SIDE; lane = lane + 1) begin : g_side
        assign m_window[(row*WIN_COLS+lane)*CELL_W+:CELL_W] =
            col_old_reg[(row*SIDE+lane)*CELL_W+:CELL_W];
        assign m_window[(row*WIN_COLS+SIDE+LANES+lane)*CELL_W+:CELL_W] =
            col_new_reg[(row*LANES+lane)*CELL_W+:CELL_W];
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mid
        assign m_window[(row*WIN_COLS+SIDE+lane)*CELL_W+:CELL_W] =
            col_mid_reg[(row*LANES+lane)*CELL_W+:CELL_W];
      end
    end
  endgenerate

endmodule
