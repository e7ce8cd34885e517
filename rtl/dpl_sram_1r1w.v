// Two-port SRAM wrapper, one read and one write port

module dpl_sram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef DPL_ASAP7_MACROS

  // Register-file macros: 64x64 or 128x64
  localparam FLOP_LIMIT = 4096;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read port
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] wr_word;
      wire [MACRO_ADDR_W-1:0] rd_word;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      reg [ROW_W-1:0] read_row_reg;
      wire [COLS*MACRO_WIDTH-1:0] wide_wdata;
      wire [ROWS*COLS*MACRO_WIDTH-1:0] macro_rdata;
      genvar r;
      genvar c;

      // Split the addresses into macro row and word. The macros can hold more words than
      // the memory, so the addresses are zero-extended first.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] wr_addr_wide = {{(32 - ADDR_W) {1'b0}}, wr_addr};
      wire [31:0] rd_addr_wide = {{(32 - ADDR_W) {1'b0}}, rd_addr};
      /* verilator lint_on UNUSEDSIGNAL */

      if (ROWS > 1) begin : g_rows
        wire [ROW_W+MACRO_ADDR_W-1:0] full_wr_addr = wr_addr_wide[ROW_W+MACRO_ADDR_W-1:0];
        wire [ROW_W+MACRO_ADDR_W-1:0] full_rd_addr = rd_addr_wide[ROW_W+MACRO_ADDR_W-1:0];
        assign wr_word = full_wr_addr[MACRO_ADDR_W-1:0];
        assign rd_word = full_rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row  = full_wr_addr[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
        assign rd_row  = full_rd_addr[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row
        wire [MACRO_ADDR_W-1:0] full_wr_addr = wr_addr_wide[MACRO_ADDR_W-1:0];
        wire [MACRO_ADDR_W-1:0] full_rd_addr = rd_addr_wide[MACRO_ADDR_W-1:0];
        assign wr_word = full_wr_addr;
        assign rd_word = full_rd_addr;
        assign wr_row  = 1'b0;
        assign rd_row  = 1'b0;
      end

      assign wide_wdata = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};

      // Remember the row that a read addressed
      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_row_macros
        wire write_select = wr_en && (wr_row == r);
        wire read_select = rd_en && (rd_row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col_macros
          wire [MACRO_WIDTH-1:0] word_out;
          if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (rd_word),
                .rdata_out(word_out),
                .wen_in   (write_select),
                .waddr_in (wr_word),
                .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (rd_word),
                .rdata_out(word_out),
                .wen_in   (write_select),
                .waddr_in (wr_word),
                .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          assign macro_rdata[(r*COLS+c)*MACRO_WIDTH+:MACRO_WIDTH] = word_out;
        end
      end

      // Select the row that was read. The macro columns can be wider than the
      // word, so the top bits of the last column are left unread.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [COLS*MACRO_WIDTH-1:0] row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      integer read_row;
      always @(*) begin
        row_rdata = macro_rdata[0+:COLS*MACRO_WIDTH];
        for (read_row = 1; read_row < ROWS; read_row = read_row + 1) begin
          if (read_row_reg == read_row[ROW_W-1:0]) begin
            row_rdata = macro_rdata[read_row*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH];
          end
        end
      end

      assign rd_data = row_rdata[WIDTH-1:0];
    end
  endgenerate

`else

  // Give the model every address the port can carry, so that no read passes its end
  reg [WIDTH-1:0] mem[0:(1<<ADDR_W)-1];
  reg [WIDTH-1:0] rd_data_reg;

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read port, one cycle latency
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

`endif

endmodule
