// Defect correction lane

`include "dpl_defs.vh"

module dpl_fe_dpc_lane (
    input  wire                    aclk,
    input  wire [             3:0] stage_en,
    input  wire                    static_en,
    input  wire                    dynamic_en,
    input  wire [  `DPL_PIX_W-1:0] hot,
    input  wire [  `DPL_PIX_W-1:0] cold,
    input  wire [  `DPL_PIX_W-1:0] center_value,
    input  wire                    center_sat,
    input  wire                    center_pad,
    input  wire                    center_defect,
    input  wire [8*`DPL_PIX_W-1:0] neighbor_value,
    input  wire [             7:0] neighbor_sat,
    input  wire [             7:0] neighbor_pad,
    output reg  [  `DPL_PIX_W-1:0] m_value,
    output reg                     m_sat
);

  localparam PIX_W = `DPL_PIX_W;
  localparam NEIGHBORS = 8;

  // Order a pair, larger value first
  function [2*PIX_W-1:0] exchange;
    input [PIX_W-1:0] first;
    input [PIX_W-1:0] second;
    begin
      exchange = (first > second) ? {first, second} : {second, first};
    end
  endfunction

  // Per-pixel decisions that need no sorting
  wire                blocked = center_pad || (neighbor_pad != 8'd0);
  wire                listed = static_en && center_defect;
  wire                detect = dynamic_en && !center_sat;
  wire                neighbor_saturated = (neighbor_sat != 8'd0);

  // The eight neighbors go through a six-level odd-even merge network. Two
  // compare-exchange levels of 12 bits fit one stage at the slow corner, so
  // the network takes three stages and the decision a fourth.

  // Stage 1: sorting levels 1 and 2
  reg     [PIX_W-1:0] level0                                         [0:NEIGHBORS-1];
  reg     [PIX_W-1:0] level1                                         [0:NEIGHBORS-1];
  reg     [PIX_W-1:0] level2                                         [0:NEIGHBORS-1];
  reg     [PIX_W-1:0] sorted2_reg                                    [0:NEIGHBORS-1];
  reg     [PIX_W-1:0] value1_reg;
  reg                 sat1_reg;
  reg                 blocked1_reg;
  reg                 listed1_reg;
  reg                 detect1_reg;
  reg                 neighbor_saturated1_reg;
  integer             pair;

  always @(*) begin
    for (pair = 0; pair < NEIGHBORS; pair = pair + 1) begin
      level0[pair] = neighbor_value[pair*PIX_W+:PIX_W];
    end
    for (pair = 0; pair < NEIGHBORS; pair = pair + 2) begin
      {level1[pair+1], level1[pair]} = exchange(level0[pair], level0[pair+1]);
    end
    for (pair = 0; pair < NEIGHBORS; pair = pair + 4) begin
      {level2[pair+2], level2[pair]}   = exchange(level1[pair], level1[pair+2]);
      {level2[pair+3], level2[pair+1]} = exchange(level1[pair+1], level1[pair+3]);
    end
  end

  always @(posedge aclk) begin
    if (stage_en[0]) begin
      for (pair = 0; pair < NEIGHBORS; pair = pair + 1) begin
        sorted2_reg[pair] <= level2[pair];
      end
      value1_reg              <= center_value;
      sat1_reg                <= center_sat;
      blocked1_reg            <= blocked;
      listed1_reg             <= listed;
      detect1_reg             <= detect;
      neighbor_saturated1_reg <= neighbor_saturated;
    end
  end

  // Stage 2: sorting levels 3 and 4, which give the minimum and maximum
  reg [PIX_W-1:0] level3                  [0:NEIGHBORS-1];
  reg [PIX_W-1:0] level4                  [0:NEIGHBORS-1];
  reg [PIX_W-1:0] sorted4_reg             [0:NEIGHBORS-1];
  reg [PIX_W-1:0] value2_reg;
  reg             sat2_reg;
  reg             blocked2_reg;
  reg             listed2_reg;
  reg             detect2_reg;
  reg             neighbor_saturated2_reg;

  always @(*) begin
    for (pair = 0; pair < NEIGHBORS; pair = pair + 1) begin
      level3[pair] = sorted2_reg[pair];
    end
    {level3[2], level3[1]} = exchange(sorted2_reg[1], sorted2_reg[2]);
    {level3[6], level3[5]} = exchange(sorted2_reg[5], sorted2_reg[6]);
    for (pair = 0; pair < NEIGHBORS / 2; pair = pair + 1) begin
      {level4[pair+4], level4[pair]} = exchange(level3[pair], level3[pair+4]);
    end
  end

  always @(posedge aclk) begin
    if (stage_en[1]) begin
      for (pair = 0; pair < NEIGHBORS; pair = pair + 1) begin
        sorted4_reg[pair] <= level4[pair];
      end
      value2_reg              <= value1_reg;
      sat2_reg                <= sat1_reg;
      blocked2_reg            <= blocked1_reg;
      listed2_reg             <= listed1_reg;
      detect2_reg             <= detect1_reg;
      neighbor_saturated2_reg <= neighbor_saturated1_reg;
    end
  end

  // Stage 3: the two middle values and the distances to the extremes
  wire [PIX_W-1:0] minimum = sorted4_reg[0];
  wire [PIX_W-1:0] maximum = sorted4_reg[NEIGHBORS-1];
  reg  [PIX_W-1:0] level5_3;
  reg  [PIX_W-1:0] level5_4;
  reg  [PIX_W-1:0] lower_reg;
  reg  [PIX_W-1:0] upper_reg;
  reg  [  PIX_W:0] above_reg;
  reg  [  PIX_W:0] below_reg;
  reg  [PIX_W-1:0] value3_reg;
  reg              sat3_reg;
  reg              blocked3_reg;
  reg              listed3_reg;
  reg              detect3_reg;
  reg              neighbor_saturated3_reg;

  // Level 5 exchanges (2,4) and (3,5), keeping only the inner outputs
  always @(*) begin
    level5_3 = (sorted4_reg[3] < sorted4_reg[5]) ? sorted4_reg[3] : sorted4_reg[5];
    level5_4 = (sorted4_reg[2] > sorted4_reg[4]) ? sorted4_reg[2] : sorted4_reg[4];
  end

  always @(posedge aclk) begin
    if (stage_en[2]) begin
      {upper_reg, lower_reg}  <= exchange(level5_3, level5_4);
      above_reg               <= {1'b0, value2_reg} - {1'b0, maximum};
      below_reg               <= {1'b0, minimum} - {1'b0, value2_reg};
      value3_reg              <= value2_reg;
      sat3_reg                <= sat2_reg;
      blocked3_reg            <= blocked2_reg;
      listed3_reg             <= listed2_reg;
      detect3_reg             <= detect2_reg;
      neighbor_saturated3_reg <= neighbor_saturated2_reg;
    end
  end

  // Stage 4: classify and replace with the median
  wire           is_hot = !above_reg[PIX_W] && (above_reg[PIX_W-1:0] > hot);
  wire           is_cold = !below_reg[PIX_W] && (below_reg[PIX_W-1:0] > cold);
  wire           replace = !blocked3_reg && (listed3_reg || (detect3_reg && (is_hot || is_cold)));
  // The mean rounds down, so the sum's lowest bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PIX_W:0] middle_sum = {1'b0, lower_reg} + {1'b0, upper_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (stage_en[3]) begin
      m_value <= replace ? middle_sum[PIX_W:1] : value3_reg;
      m_sat   <= replace ? neighbor_saturated3_reg : sat3_reg;
    end
  end

endmodule
