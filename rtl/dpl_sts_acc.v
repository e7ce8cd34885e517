// Statistics tile accumulator

module dpl_sts_acc #(
    parameter ROW_W    = 4,
    parameter COL_W    = 4,
    parameter BANK_W   = 2,
    parameter VALUE_W  = 16,
    parameter WEIGHT_W = 8,
    parameter BIN_W    = 5,
    parameter SUM_W    = 34,
    parameter LOW_W    = 32,
    parameter COUNT_W  = 18,
    parameter HIST_W   = 26,
    parameter TILE_W   = ROW_W + COL_W,
    parameter ADDR_W   = 1 + TILE_W - BANK_W,
    parameter WORD_W   = 2 * SUM_W + COUNT_W + (1 << BIN_W) * HIST_W
) (
    input wire aclk,
    input wire aresetn,

    // Statistics bank that takes this frame
    input wire acc_bank,

    // Beats with their tile and gated lane figures
    input wire                  s_valid,
    input wire                  s_sof,
    input wire                  s_eof,
    input wire [    TILE_W-1:0] s_tile,
    input wire [ 4*VALUE_W-1:0] s_s0,
    input wire [ 4*VALUE_W-1:0] s_dolp,
    input wire [           3:0] s_above,
    input wire [   4*BIN_W-1:0] s_bin,
    input wire [4*WEIGHT_W-1:0] s_weight,

    // Tile memory, column bank selected by mem_*_sel
    output wire              mem_rd_en,
    output wire [BANK_W-1:0] mem_rd_sel,
    output wire [ADDR_W-1:0] mem_rd_addr,
    input  wire [WORD_W-1:0] mem_rd_data,
    output wire              mem_wr_en,
    output wire [BANK_W-1:0] mem_wr_sel,
    output wire [ADDR_W-1:0] mem_wr_addr,
    output wire [WORD_W-1:0] mem_wr_data,

    // Tiles that received beats in a bank's last frame
    input  wire              query_bank,
    input  wire [TILE_W-1:0] query_tile,
    output wire              query_touched,

    // Last segment of the frame written back
    output reg  frame_end,
    output wire busy
);

  localparam TILES = 1 << TILE_W;
  localparam BINS = 1 << BIN_W;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam PAIR_W = VALUE_W + 1;
  localparam DELTA_W = VALUE_W + 2;
  localparam MERGE_W = WEIGHT_W + 2;
  localparam DOLP_POS = SUM_W;
  localparam COUNT_POS = 2 * SUM_W;
  localparam HIST_POS = 2 * SUM_W + COUNT_W;

  integer lane;
  integer other;
  integer bin;

  // Input stage
  reg p1_valid_reg;
  reg p1_sof_reg;
  reg p1_eof_reg;
  reg p1_bank_reg;
  reg [TILE_W-1:0] p1_tile_reg;
  reg [4*VALUE_W-1:0] p1_s0_reg;
  reg [4*VALUE_W-1:0] p1_dolp_reg;
  reg [3:0] p1_above_reg;
  reg [4*BIN_W-1:0] p1_bin_reg;
  reg [4*WEIGHT_W-1:0] p1_weight_reg;

  // Segment detection and tiles touched this frame
  reg [TILE_W-1:0] last_tile_reg;
  reg [2*TILES-1:0] touched_reg;

  // Pair sums and merged lanes
  reg p2_valid_reg;
  reg p2_eof_reg;
  reg p2_bank_reg;
  reg p2_seg_start_reg;
  reg p2_read_reg;
  reg [TILE_W-1:0] p2_tile_reg;
  reg [2*PAIR_W-1:0] p2_s0_pair_reg;
  reg [2*PAIR_W-1:0] p2_dolp_pair_reg;
  reg [3:0] p2_above_reg;
  reg [4*BIN_W-1:0] p2_bin_reg;
  reg [4*MERGE_W-1:0] p2_merged_reg;

  // Beat deltas and the word read for a segment
  reg p3_valid_reg;
  reg p3_eof_reg;
  reg p3_bank_reg;
  reg p3_seg_start_reg;
  reg p3_read_reg;
  reg [TILE_W-1:0] p3_tile_reg;
  reg [DELTA_W-1:0] p3_s0_delta_reg;
  reg [DELTA_W-1:0] p3_dolp_delta_reg;
  reg [2:0] p3_count_delta_reg;
  reg [BINS*MERGE_W-1:0] p3_hist_delta_reg;
  reg [WORD_W-1:0] p3_word_reg;

  // Open segment, its sums kept with the low-word carries pending
  reg open_reg;
  reg last_eof_reg;
  reg seg_bank_reg;
  reg [TILE_W-1:0] seg_tile_reg;
  reg [LOW_W-1:0] s0_low_reg;
  reg [HIGH_W-1:0] s0_high_reg;
  reg s0_carry_reg;
  reg [LOW_W-1:0] dolp_low_reg;
  reg [HIGH_W-1:0] dolp_high_reg;
  reg dolp_carry_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [BINS*HIST_W-1:0] hist_reg;

  // Segment starts and reads
  wire seg_start = p1_sof_reg || (p1_tile_reg != last_tile_reg);
  wire read_word = p1_valid_reg && seg_start && !p1_sof_reg &&
      touched_reg[{p1_bank_reg, p1_tile_reg}];

  // Capture the beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      p1_valid_reg <= 1'b0;
      p1_sof_reg   <= 1'b0;
      p1_eof_reg   <= 1'b0;
      p1_bank_reg  <= 1'b0;
      p1_tile_reg  <= {TILE_W{1'b0}};
    end else begin
      p1_valid_reg <= s_valid;
      if (s_valid) begin
        p1_sof_reg  <= s_sof;
        p1_eof_reg  <= s_eof;
        p1_bank_reg <= acc_bank;
        p1_tile_reg <= s_tile;
      end
    end
  end

  always @(posedge aclk) begin
    if (s_valid) begin
      p1_s0_reg     <= s_s0;
      p1_dolp_reg   <= s_dolp;
      p1_above_reg  <= s_above;
      p1_bin_reg    <= s_bin;
      p1_weight_reg <= s_weight;
    end
  end

  // Mark tiles touched, and clear the bank at a frame's first beat
  reg [2*TILES-1:0] touched_next;

  always @(*) begin
    touched_next = touched_reg;
    if (p1_sof_reg) begin
      if (p1_bank_reg) begin
        touched_next[TILES+:TILES] = {TILES{1'b0}};
      end else begin
        touched_next[0+:TILES] = {TILES{1'b0}};
      end
    end
    touched_next[{p1_bank_reg, p1_tile_reg}] = 1'b1;
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      last_tile_reg <= {TILE_W{1'b0}};
      touched_reg   <= {(2 * TILES) {1'b0}};
    end else if (p1_valid_reg) begin
      last_tile_reg <= p1_tile_reg;
      touched_reg   <= touched_next;
    end
  end

  assign query_touched = touched_reg[{query_bank, query_tile}];

  // Merge lanes that share a bin, summing the matching weights as a tree
  reg [ 4*MERGE_W-1:0] merged;
  reg [4*WEIGHT_W-1:0] matching;

  always @(*) begin
    merged = {(4 * MERGE_W) {1'b0}};
    for (lane = 0; lane < 4; lane = lane + 1) begin
      for (other = 0; other < 4; other = other + 1) begin
        if (p1_bin_reg[other*BIN_W+:BIN_W] == p1_bin_reg[lane*BIN_W+:BIN_W]) begin
          matching[other*WEIGHT_W+:WEIGHT_W] = p1_weight_reg[other*WEIGHT_W+:WEIGHT_W];
        end else begin
          matching[other*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{1'b0}};
        end
      end
      merged[lane*MERGE_W+:MERGE_W] =
          ({2'b00, matching[0+:WEIGHT_W]} + {2'b00, matching[WEIGHT_W+:WEIGHT_W]}) +
          ({2'b00, matching[2*WEIGHT_W+:WEIGHT_W]} + {2'b00, matching[3*WEIGHT_W+:WEIGHT_W]});
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      p2_valid_reg     <= 1'b0;
      p2_eof_reg       <= 1'b0;
      p2_bank_reg      <= 1'b0;
      p2_seg_start_reg <= 1'b0;
      p2_read_reg      <= 1'b0;
      p2_tile_reg      <= {TILE_W{1'b0}};
    end else begin
      p2_valid_reg <= p1_valid_reg;
      if (p1_valid_reg) begin
        p2_eof_reg       <= p1_eof_reg;
        p2_bank_reg      <= p1_bank_reg;
        p2_seg_start_reg <= seg_start;
        p2_read_reg      <= read_word;
        p2_tile_reg      <= p1_tile_reg;
      end
    end
  end

  always @(posedge aclk) begin
    if (p1_valid_reg) begin
      p2_s0_pair_reg <= {
        {1'b0, p1_s0_reg[3*VALUE_W+:VALUE_W]} + {1'b0, p1_s0_reg[2*VALUE_W+:VALUE_W]},
        {1'b0, p1_s0_reg[VALUE_W+:VALUE_W]} + {1'b0, p1_s0_reg[0+:VALUE_W]}
      };
      p2_dolp_pair_reg <= {
        {1'b0, p1_dolp_reg[3*VALUE_W+:VALUE_W]} + {1'b0, p1_dolp_reg[2*VALUE_W+:VALUE_W]},
        {1'b0, p1_dolp_reg[VALUE_W+:VALUE_W]} + {1'b0, p1_dolp_reg[0+:VALUE_W]}
      };
      p2_above_reg <= p1_above_reg;
      p2_bin_reg <= p1_bin_reg;
      p2_merged_reg <= merged;
    end
  end

  // Spread the merged lanes over the bins. Lanes that share a bin carry the
  // same merged weight, so they are ORed into it.
  reg [BINS*MERGE_W-1:0] hist_delta;

  always @(*) begin
    hist_delta = {(BINS * MERGE_W) {1'b0}};
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (p2_bin_reg[lane*BIN_W+:BIN_W] == bin[BIN_W-1:0]) begin
          hist_delta[bin*MERGE_W+:MERGE_W] = hist_delta[bin*MERGE_W+:MERGE_W] |
              p2_merged_reg[lane*MERGE_W+:MERGE_W];
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      p3_valid_reg     <= 1'b0;
      p3_eof_reg       <= 1'b0;
      p3_bank_reg      <= 1'b0;
      p3_seg_start_reg <= 1'b0;
      p3_read_reg      <= 1'b0;
      p3_tile_reg      <= {TILE_W{1'b0}};
    end else begin
      p3_valid_reg <= p2_valid_reg;
      if (p2_valid_reg) begin
        p3_eof_reg       <= p2_eof_reg;
        p3_bank_reg      <= p2_bank_reg;
        p3_seg_start_reg <= p2_seg_start_reg;
        p3_read_reg      <= p2_read_reg;
        p3_tile_reg      <= p2_tile_reg;
      end
    end
  end

  always @(posedge aclk) begin
    if (p2_valid_reg) begin
      p3_s0_delta_reg <= {1'b0, p2_s0_pair_reg[PAIR_W+:PAIR_W]} + {1'b0, p2_s0_pair_reg[0+:PAIR_W]};
      p3_dolp_delta_reg  <= {1'b0, p2_dolp_pair_reg[PAIR_W+:PAIR_W]} +
          {1'b0, p2_dolp_pair_reg[0+:PAIR_W]};
      p3_count_delta_reg <= {2'b00, p2_above_reg[0]} + {2'b00, p2_above_reg[1]} +
          {2'b00, p2_above_reg[2]} + {2'b00, p2_above_reg[3]};
      p3_hist_delta_reg <= hist_delta;
    end
  end

  // Register the word read for the segment
  always @(posedge aclk) begin
    if (p2_valid_reg && p2_read_reg) begin
      p3_word_reg <= mem_rd_data;
    end
  end

  // Pick the segment's base: the word read, zero for a tile's first segment
  // in the frame, or the forwarded sums while the segment goes on
  wire                   from_memory = p3_seg_start_reg && p3_read_reg;
  wire                   from_zero = p3_seg_start_reg && !p3_read_reg;

  reg  [      LOW_W-1:0] s0_low_base;
  reg  [     HIGH_W-1:0] s0_high_base;
  reg                    s0_carry_base;
  reg  [      LOW_W-1:0] dolp_low_base;
  reg  [     HIGH_W-1:0] dolp_high_base;
  reg                    dolp_carry_base;
  reg  [    COUNT_W-1:0] count_base;
  reg  [BINS*HIST_W-1:0] hist_base;

  always @(*) begin
    if (from_memory) begin
      s0_low_base     = p3_word_reg[0+:LOW_W];
      s0_high_base    = p3_word_reg[LOW_W+:HIGH_W];
      s0_carry_base   = 1'b0;
      dolp_low_base   = p3_word_reg[DOLP_POS+:LOW_W];
      dolp_high_base  = p3_word_reg[DOLP_POS+LOW_W+:HIGH_W];
      dolp_carry_base = 1'b0;
      count_base      = p3_word_reg[COUNT_POS+:COUNT_W];
      hist_base       = p3_word_reg[HIST_POS+:BINS*HIST_W];
    end else if (from_zero) begin
      s0_low_base     = {LOW_W{1'b0}};
      s0_high_base    = {HIGH_W{1'b0}};
      s0_carry_base   = 1'b0;
      dolp_low_base   = {LOW_W{1'b0}};
      dolp_high_base  = {HIGH_W{1'b0}};
      dolp_carry_base = 1'b0;
      count_base      = {COUNT_W{1'b0}};
      hist_base       = {(BINS * HIST_W) {1'b0}};
    end else begin
      s0_low_base     = s0_low_reg;
      s0_high_base    = s0_high_reg;
      s0_carry_base   = s0_carry_reg;
      dolp_low_base   = dolp_low_reg;
      dolp_high_base  = dolp_high_reg;
      dolp_carry_base = dolp_carry_reg;
      count_base      = count_reg;
      hist_base       = hist_reg;
    end
  end

  // Add the beat. The low words carry into the high words a cycle later, so
  // no add in the loop is wider than the low word. LOW_W must be at least
  // VALUE_W + 2 to keep that carry to one bit.
  wire [LOW_W:0] s0_low_sum = {1'b0, s0_low_base} + {{(LOW_W + 1 - DELTA_W) {1'b0}}, p3_s0_delta_reg};
  wire [LOW_W:0] dolp_low_sum = {1'b0, dolp_low_base} +
      {{(LOW_W + 1 - DELTA_W) {1'b0}}, p3_dolp_delta_reg};
  wire [COUNT_W-1:0] count_sum = count_base + {{(COUNT_W - 3) {1'b0}}, p3_count_delta_reg};
  reg [BINS*HIST_W-1:0] hist_sum;

  always @(*) begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      hist_sum[bin*HIST_W+:HIST_W] = hist_base[bin*HIST_W+:HIST_W] +
          {{(HIST_W - MERGE_W) {1'b0}}, p3_hist_delta_reg[bin*MERGE_W+:MERGE_W]};
    end
  end

  // Write the open segment back when the next one starts or the frame ends
  wire write_back = open_reg && (p3_valid_reg ? p3_seg_start_reg : last_eof_reg);

  always @(posedge aclk) begin
    if (!aresetn) begin
      open_reg     <= 1'b0;
      last_eof_reg <= 1'b0;
      seg_bank_reg <= 1'b0;
      seg_tile_reg <= {TILE_W{1'b0}};
      frame_end    <= 1'b0;
    end else begin
      frame_end <= write_back && last_eof_reg;
      if (p3_valid_reg) begin
        open_reg     <= 1'b1;
        last_eof_reg <= p3_eof_reg;
        if (p3_seg_start_reg) begin
          seg_bank_reg <= p3_bank_reg;
          seg_tile_reg <= p3_tile_reg;
        end
      end else if (write_back) begin
        open_reg     <= 1'b0;
        last_eof_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (p3_valid_reg) begin
      s0_low_reg     <= s0_low_sum[LOW_W-1:0];
      s0_high_reg    <= s0_high_base + {{(HIGH_W - 1) {1'b0}}, s0_carry_base};
      s0_carry_reg   <= s0_low_sum[LOW_W];
      dolp_low_reg   <= dolp_low_sum[LOW_W-1:0];
      dolp_high_reg  <= dolp_high_base + {{(HIGH_W - 1) {1'b0}}, dolp_carry_base};
      dolp_carry_reg <= dolp_low_sum[LOW_W];
      count_reg      <= count_sum;
      hist_reg       <= hist_sum;
    end
  end

  // Tile memory requests, column bank from tile column bits BANK_W:1
  assign mem_rd_en = read_word;
  assign mem_rd_sel = p1_tile_reg[BANK_W:1];
  assign mem_rd_addr = {p1_bank_reg, p1_tile_reg[TILE_W-1:BANK_W+1], p1_tile_reg[0]};
  assign mem_wr_en = write_back;
  assign mem_wr_sel = seg_tile_reg[BANK_W:1];
  assign mem_wr_addr = {seg_bank_reg, seg_tile_reg[TILE_W-1:BANK_W+1], seg_tile_reg[0]};
  assign mem_wr_data = {
    hist_reg,
    count_reg,
    dolp_high_reg + {{(HIGH_W - 1) {1'b0}}, dolp_carry_reg},
    dolp_low_reg,
    s0_high_reg + {{(HIGH_W - 1) {1'b0}}, s0_carry_reg},
    s0_low_reg
  };

  assign busy = p1_valid_reg || p2_valid_reg || p3_valid_reg || open_reg;

endmodule
