// Statistics window read-out

`include "dpl_defs.vh"

module dpl_sts_read #(
    parameter ROW_W   = 4,
    parameter COL_W   = 4,
    parameter BANK_W  = 2,
    parameter BIN_W   = 5,
    parameter SUM_W   = 34,
    parameter LOW_W   = 32,
    parameter COUNT_W = 18,
    parameter HIST_W  = 26,
    parameter TILE_W  = ROW_W + COL_W,
    parameter ADDR_W  = 1 + TILE_W - BANK_W,
    parameter WORD_W  = 2 * SUM_W + COUNT_W + (1 << BIN_W) * HIST_W
) (
    input wire aclk,
    input wire aresetn,

    // Window reads, tile in the high bits and word in the low six
    input  wire                                  rd_en,
    input  wire [TILE_W+`DPL_STS_WORD_IDX_W-1:0] rd_addr,
    output reg  [                          31:0] rd_data,
    output reg                                   rd_valid,

    // Published bank, held while its last segment is written back
    input wire published,
    input wire pub_bank,
    input wire hold,

    // Touched flag of the addressed tile
    output wire [TILE_W-1:0] query_tile,
    input  wire              query_touched,

    // Tile memory, taken only when the accumulator leaves it free
    input  wire [(1<<BANK_W)-1:0] mem_busy,
    output wire                   mem_rd_en,
    output wire [     BANK_W-1:0] mem_rd_sel,
    output wire [     ADDR_W-1:0] mem_rd_addr,
    input  wire [     WORD_W-1:0] mem_rd_data
);

  localparam WORD_IDX_W = `DPL_STS_WORD_IDX_W;
  localparam BINS = 1 << BIN_W;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam DOLP_POS = SUM_W;
  localparam COUNT_POS = 2 * SUM_W;
  localparam HIST_POS = 2 * SUM_W + COUNT_W;
  localparam [WORD_IDX_W-1:0] HIST_WORD = 8;
  localparam [WORD_IDX_W-1:0] BIN_WORDS = 1 << BIN_W;
  localparam [WORD_IDX_W-1:0] HIST_END = HIST_WORD + BIN_WORDS;

  integer bin;

  reg pending_reg;
  reg fetched_reg;
  reg bank_reg;
  reg [TILE_W-1:0] tile_reg;
  reg [WORD_IDX_W-1:0] word_reg;

  wire [TILE_W-1:0] request_tile = rd_addr[WORD_IDX_W+:TILE_W];
  wire [WORD_IDX_W-1:0] request_word = rd_addr[0+:WORD_IDX_W];
  wire mapped_word = (request_word <= 4) || (request_word >= HIST_WORD && request_word < HIST_END);
  wire hit = published && query_touched && mapped_word;
  wire [BANK_W-1:0] column_bank = tile_reg[BANK_W:1];
  wire issue = pending_reg && !hold && !mem_busy[column_bank];

  assign query_tile = request_tile;

  // Hold the request until its column bank is free
  always @(posedge aclk) begin
    if (!aresetn) begin
      pending_reg <= 1'b0;
      fetched_reg <= 1'b0;
      bank_reg    <= 1'b0;
      tile_reg    <= {TILE_W{1'b0}};
      word_reg    <= {WORD_IDX_W{1'b0}};
    end else begin
      fetched_reg <= issue;
      if (rd_en) begin
        pending_reg <= hit;
        bank_reg    <= pub_bank;
        tile_reg    <= request_tile;
        word_reg    <= request_word;
      end else if (issue) begin
        pending_reg <= 1'b0;
      end
    end
  end

  assign mem_rd_en   = issue;
  assign mem_rd_sel  = column_bank;
  assign mem_rd_addr = {bank_reg, tile_reg[TILE_W-1:BANK_W+1], tile_reg[0]};

  // Select the word
  wire [BIN_W-1:0] hist_bin = word_reg[BIN_W-1:0] - HIST_WORD[BIN_W-1:0];
  reg  [     31:0] word_data;

  always @(*) begin
    word_data = 32'd0;
    case (word_reg)
      0: word_data[LOW_W-1:0] = mem_rd_data[0+:LOW_W];
      1: word_data[HIGH_W-1:0] = mem_rd_data[LOW_W+:HIGH_W];
      2: word_data[LOW_W-1:0] = mem_rd_data[DOLP_POS+:LOW_W];
      3: word_data[HIGH_W-1:0] = mem_rd_data[DOLP_POS+LOW_W+:HIGH_W];
      4: word_data[COUNT_W-1:0] = mem_rd_data[COUNT_POS+:COUNT_W];
      default: begin
        for (bin = 0; bin < BINS; bin = bin + 1) begin
          if (hist_bin == bin[BIN_W-1:0]) begin
            word_data[HIST_W-1:0] = mem_rd_data[HIST_POS+bin*HIST_W+:HIST_W];
          end
        end
      end
    endcase
  end

  // Answer a miss at once and a hit once its word is back
  always @(posedge aclk) begin
    if (!aresetn) begin
      rd_valid <= 1'b0;
      rd_data  <= 32'd0;
    end else begin
      rd_valid <= (rd_en && !hit) || fetched_reg;
      if (rd_en && !hit) begin
        rd_data <= 32'd0;
      end else if (fetched_reg) begin
        rd_data <= word_data;
      end
    end
  end

endmodule
