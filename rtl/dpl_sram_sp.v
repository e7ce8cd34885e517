// Single-port SRAM wrapper

module dpl_sram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef DPL_ASAP7_MACROS

  // Macro kinds: 0 256x256, 1 64x256, 2 2048x39, 3 256x32, 4 128x64
  localparam FLOP_LIMIT = 4096;
  localparam KINDS = 5;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 256;
        1: kind_depth = 64;
        2: kind_depth = 2048;
        3: kind_depth = 256;
        default: kind_depth = 128;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 256;
        1: kind_width = 256;
        2: kind_width = 39;
        3: kind_width = 32;
        default: kind_width = 64;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        0: kind_area = 2752;
        1: kind_area = 1517;
        2: kind_area = 3354;
        3: kind_area = 344;
        default: kind_area = 344;
      endcase
    end
  endfunction

  // Pick the kind with the least total macro area
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer area;
    integer best_area;
    begin
      best_kind = 0;
      best_area = 0;
      for (kind = 0; kind < KINDS; kind = kind + 1) begin
        area = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
            ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
        if (kind == 0 || area < best_area) begin
          best_kind = kind;
          best_area = area;
        end
      end
    end
  endfunction

  localparam KIND = best_kind(DEPTH, WIDTH);
  localparam MACRO_DEPTH = kind_depth(KIND);
  localparam MACRO_WIDTH = kind_width(KIND);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Access the array
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      reg [ROW_W-1:0] read_row_reg;
      wire [COLS*MACRO_WIDTH-1:0] wide_wdata;
      wire [ROWS*COLS*MACRO_WIDTH-1:0] macro_rdata;
      genvar r;
      genvar c;

      // Split the address into macro row and word. The macros can hold more words than
      // the memory, so the address is zero-extended first.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] addr_wide = {{(32 - ADDR_W) {1'b0}}, addr};
      /* verilator lint_on UNUSEDSIGNAL */

      if (ROWS > 1) begin : g_rows
        wire [ROW_W+MACRO_ADDR_W-1:0] full_addr = addr_wide[ROW_W+MACRO_ADDR_W-1:0];
        assign macro_addr = full_addr[MACRO_ADDR_W-1:0];
        assign row = full_addr[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row
        wire [MACRO_ADDR_W-1:0] full_addr = addr_wide[MACRO_ADDR_W-1:0];
        assign macro_addr = full_addr;
        assign row = 1'b0;
      end

      assign wide_wdata = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

      // Remember the row that a read addressed
      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_row_macros
        wire select = en && (row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col_macros
          wire [MACRO_WIDTH-1:0] word_out;
          if (KIND == 0) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (word_out)
            );
          end else if (KIND == 1) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (word_out)
            );
          end else if (KIND == 2) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (word_out)
            );
          end else if (KIND == 3) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (word_out)
            );
          end else begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (word_out)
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

      assign rdata = row_rdata[WIDTH-1:0];
    end
  endgenerate

`else

  // Give the model every address the port can carry, so that no read passes its end
  reg [WIDTH-1:0] mem[0:(1<<ADDR_W)-1];
  reg [WIDTH-1:0] rdata_reg;

  // Access the array, read data one cycle later
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_reg <= mem[addr];
      end
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
