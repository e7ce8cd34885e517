// Tone table, two banks of flops

`include "dpl_defs.vh"

module dpl_map_tone (
    input wire aclk,

    // Table write
    input wire       wr_en,
    input wire       wr_bank,
    input wire [7:0] wr_addr,
    input wire [7:0] wr_data,

    // One read a lane, value one cycle later
    input  wire                    rd_bank,
    input  wire [`DPL_LANES*8-1:0] rd_index,
    output reg  [`DPL_LANES*8-1:0] rd_value
);

  localparam LANES = `DPL_LANES;
  localparam ENTRIES = `DPL_TONE_ENTRIES;

  reg [7:0] bank0_reg[0:ENTRIES-1];
  reg [7:0] bank1_reg[0:ENTRIES-1];

  integer lane;

  // Write an entry
  always @(posedge aclk) begin
    if (wr_en && !wr_bank) begin
      bank0_reg[wr_addr] <= wr_data;
    end
    if (wr_en && wr_bank) begin
      bank1_reg[wr_addr] <= wr_data;
    end
  end

  // Look up every lane in the selected bank
  always @(posedge aclk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rd_value[8*lane+:8] <= rd_bank ? bank1_reg[rd_index[8*lane+:8]] :
          bank0_reg[rd_index[8*lane+:8]];
    end
  end

endmodule
