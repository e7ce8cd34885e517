// Color-polarization window line buffers and columns

module dpl_cpd_win_lbuf #(
    parameter LANES    = 4,
    parameter CELL_W   = 14,
    parameter LB_ROWS  = 6,
    parameter WIN_COLS = 10,
    parameter DEPTH    = 672,
    parameter ADDR_W   = 10
) (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   s_shift,
    input  wire                                   s_hold,
    input  wire                                   s_tail,
    input  wire                                   s_rd_en,
    input  wire                                   s_wr_en,
    input  wire [                     ADDR_W-1:0] s_addr,
    input  wire [               LANES*CELL_W-1:0] s_cells,
    output wire [(LB_ROWS+1)*WIN_COLS*CELL_W-1:0] m_window
);

  // Column rows run from the input row (0) to the oldest stored row (LB_ROWS)
  localparam WIN_ROWS = LB_ROWS + 1;
  localparam BEAT_W = LANES * CELL_W;
  localparam STORE_W = LB_ROWS * BEAT_W;
  localparam WORD_W = 2 * STORE_W;
  localparam SIDE = (WIN_COLS - LANES) / 2;
  localparam SIDE_W = SIDE * CELL_W;

  wire [         WORD_W-1:0] rdata;
  wire [         WORD_W-1:0] wdata;
  wire [WIN_ROWS*BEAT_W-1:0] column;

  reg                        rd_pend_reg;
  reg  [        STORE_W-1:0] even_reg;
  reg  [        STORE_W-1:0] odd_reg;
  reg  [        STORE_W-1:0] odd_hold_reg;
  reg  [        STORE_W-1:0] tail_reg;
  reg  [WIN_ROWS*BEAT_W-1:0] col_new_reg;
  reg  [WIN_ROWS*BEAT_W-1:0] col_mid_reg;
  reg  [WIN_ROWS*SIDE_W-1:0] col_old_reg;

  // Stored rows of two beats in one word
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

  // Write back the pair with every row one further down
  assign wdata = {column[0+:STORE_W], col_new_reg[0+:STORE_W]};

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
      even_reg <= rdata[0+:STORE_W];
      odd_reg  <= rdata[STORE_W+:STORE_W];
    end
  end

  // Keep the odd half, because the next prefetch lands before its beat
  always @(posedge aclk) begin
    if (s_hold) begin
      odd_hold_reg <= odd_reg;
    end
  end

  // Keep the odd last beat of a line in flops
  always @(posedge aclk) begin
    if (s_tail) begin
      tail_reg <= {tail_reg[0+:STORE_W-BEAT_W], s_cells};
    end
  end

  // Form the column: the input row above the stored rows
  assign column = {s_tail ? tail_reg : s_hold ? even_reg : odd_hold_reg, s_cells};

  // Shift the columns of three beats
  always @(posedge aclk) begin : p_shift
    integer r;
    if (s_shift) begin
      col_new_reg <= column;
      col_mid_reg <= col_new_reg;
      for (r = 0; r < WIN_ROWS; r = r + 1) begin
        col_old_reg[r*SIDE_W+:SIDE_W] <= col_mid_reg[r*BEAT_W+BEAT_W-SIDE_W+:SIDE_W];
      end
    end
  end

  // Lay out the window with the oldest row first
  genvar row;
  genvar col;
  generate
    for (row = 0; row < WIN_ROWS; row = row + 1) begin : g_row
      for (col = 0; col < WIN_COLS; col = col + 1) begin : g_col
        if (col < SIDE) begin : g_old
          assign m_window[(row*WIN_COLS+col)*CELL_W+:CELL_W] =
              col_old_reg[((LB_ROWS-row)*SIDE+col)*CELL_W+:CELL_W];
        end else if (col < SIDE + LANES) begin : g_mid
          assign m_window[(row*WIN_COLS+col)*CELL_W+:CELL_W] =
              col_mid_reg[((LB_ROWS-row)*LANES+col-SIDE)*CELL_W+:CELL_W];
        end else begin : g_new
          assign m_window[(row*WIN_COLS+col)*CELL_W+:CELL_W] =
              col_new_reg[((LB_ROWS-row)*LANES+col-SIDE-LANES)*CELL_W+:CELL_W];
        end
      end
    end
  endgenerate

endmodule
