// Static defect list and matcher

`include "dpl_defs.vh"

module dpl_fe_match (
    input  wire                     aclk,
    input  wire                     aresetn,
    input  wire                     frame_static,
    input  wire                     frame_bank,
    input  wire [             12:0] frame_count,
    input  wire                     dpc_wr_en,
    input  wire                     dpc_wr_bank,
    input  wire [             11:0] dpc_wr_addr,
    input  wire [`DPL_DEFECT_W-1:0] dpc_wr_data,
    input  wire                     s_valid,
    input  wire                     s_first,
    input  wire                     s_eol,
    output reg  [   `DPL_LANES-1:0] m_defect
);

  localparam LANES = `DPL_LANES;
  localparam ENTRY_W = `DPL_DEFECT_W;
  localparam PER_WORD = 4;
  localparam WORD_W = PER_WORD * ENTRY_W;
  localparam DEPTH = `DPL_DEFECTS / PER_WORD;
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(`DPL_DEFECTS + 1);
  localparam ROW_W = `DPL_Y_W - 1;
  localparam BEAT_W = `DPL_X_W - 2;
  localparam POS_W = ROW_W + BEAT_W;
  localparam SLOTS = 4;
  localparam HELD_W = 3;
  localparam DELAY = 5;
  localparam [HELD_W-1:0] CAPACITY = SLOTS;

  // Entry count of the frame, from the set it takes at its first beat
  wire frame_start = s_valid && s_first;
  wire [COUNT_W-1:0] entries_listed = frame_count[12] ? `DPL_DEFECTS : frame_count[COUNT_W-1:0];
  wire [COUNT_W-1:0] entries = frame_static ? entries_listed : {COUNT_W{1'b0}};
  wire [ADDR_W:0] words = entries[COUNT_W-1:2] + {{ADDR_W{1'b0}}, (entries[1:0] != 2'd0)};

  // Read the word of a list write, then write it back merged
  reg write_back_reg;
  reg write_bank_reg;
  reg [ADDR_W-1:0] write_word_reg;
  reg [1:0] write_slot_reg;
  reg [ENTRY_W-1:0] write_entry_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      write_back_reg <= 1'b0;
    end else begin
      write_back_reg <= dpc_wr_en;
    end
  end

  always @(posedge aclk) begin
    if (dpc_wr_en) begin
      write_bank_reg  <= dpc_wr_bank;
      write_word_reg  <= dpc_wr_addr[11:2];
      write_slot_reg  <= dpc_wr_addr[1:0];
      write_entry_reg <= dpc_wr_data;
    end
  end

  // Prefetch control. Reads start two cycles after the frame's first beat,
  // once a list write that was already under way has reached the bank that
  // the new frame reads.
  reg               wait_reg;
  reg               fetch_on_reg;
  reg  [  ADDR_W:0] fetch_word_reg;
  reg  [  ADDR_W:0] words_reg;
  reg               landing_reg;
  reg               bank_reg;
  reg               read_bank_reg;
  reg  [HELD_W-1:0] held_reg;

  wire              fetch_more = (fetch_word_reg != words_reg);
  wire [HELD_W-1:0] committed = held_reg + {{(HELD_W - 1) {1'b0}}, landing_reg};
  wire              fetch = fetch_on_reg && !frame_start && fetch_more && (committed < CAPACITY);

  always @(posedge aclk) begin
    if (!aresetn) begin
      wait_reg       <= 1'b0;
      fetch_on_reg   <= 1'b0;
      fetch_word_reg <= {(ADDR_W + 1) {1'b0}};
      words_reg      <= {(ADDR_W + 1) {1'b0}};
      landing_reg    <= 1'b0;
      bank_reg       <= 1'b0;
    end else begin
      wait_reg    <= frame_start;
      landing_reg <= fetch;
      if (frame_start) begin
        fetch_on_reg   <= 1'b0;
        fetch_word_reg <= {(ADDR_W + 1) {1'b0}};
        words_reg      <= words;
        bank_reg       <= frame_bank;
      end else begin
        if (wait_reg) begin
          fetch_on_reg <= 1'b1;
        end
        if (fetch) begin
          fetch_word_reg <= fetch_word_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (fetch) begin
      read_bank_reg <= bank_reg;
    end
  end

  // One single-port memory per bank
  wire    [WORD_W-1:0] bank_rdata[0:1];
  reg     [WORD_W-1:0] merged;
  integer              slot;

  always @(*) begin
    merged = bank_rdata[write_bank_reg];
    for (slot = 0; slot < PER_WORD; slot = slot + 1) begin
      if (write_slot_reg == slot[1:0]) begin
        merged[slot*ENTRY_W+:ENTRY_W] = write_entry_reg;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire write_read = dpc_wr_en && (dpc_wr_bank == bank);
      wire write_store = write_back_reg && (write_bank_reg == bank);
      wire fetch_here = fetch && (bank_reg == bank);
      reg [ADDR_W-1:0] address;

      always @(*) begin
        if (write_store) begin
          address = write_word_reg;
        end else if (write_read) begin
          address = dpc_wr_addr[11:2];
        end else begin
          address = fetch_word_reg[ADDR_W-1:0];
        end
      end

      dpl_sram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_list (
          .clk  (aclk),
          .en   (write_read || write_store || fetch_here),
          .we   (write_store),
          .addr (address),
          .wdata(merged),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  wire [WORD_W-1:0] landing_word = bank_rdata[read_bank_reg];

  // Delay the beats to meet the window. The prefetch waits two cycles after
  // the frame's first beat, and its first two words are in the window three
  // cycles after its first read.
  reg  [ DELAY-1:0] beat_valid_reg;
  reg  [ DELAY-1:0] beat_first_reg;
  reg  [ DELAY-1:0] beat_eol_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      beat_valid_reg <= {DELAY{1'b0}};
    end else begin
      beat_valid_reg <= {beat_valid_reg[DELAY-2:0], s_valid};
    end
  end

  always @(posedge aclk) begin
    beat_first_reg <= {beat_first_reg[DELAY-2:0], s_first};
    beat_eol_reg   <= {beat_eol_reg[DELAY-2:0], s_eol};
  end

  wire position_valid = beat_valid_reg[DELAY-1];
  reg [POS_W-1:0] next_position_reg;
  reg [POS_W-1:0] position_reg;
  reg compare_reg;

  wire [POS_W-1:0] position_now = beat_first_reg[DELAY-1] ? {POS_W{1'b0}} : next_position_reg;
  wire [ROW_W-1:0] row_now = position_now[POS_W-1:BEAT_W];

  always @(posedge aclk) begin
    if (!aresetn) begin
      compare_reg <= 1'b0;
    end else begin
      compare_reg <= position_valid;
    end
  end

  always @(posedge aclk) begin
    if (position_valid) begin
      position_reg <= position_now;
      if (beat_eol_reg[DELAY-1]) begin
        next_position_reg <= {row_now + 1'b1, {BEAT_W{1'b0}}};
      end else begin
        next_position_reg <= position_now + 1'b1;
      end
    end
  end

  // Window of two words, fed by a two-word queue
  reg     [  WORD_W-1:0] word_reg                            [0:SLOTS-1];
  reg     [         1:0] head_reg;
  reg     [ COUNT_W-1:0] left_reg;

  // Compare all eight window entries with the beat's position
  wire    [2*WORD_W-1:0] window = {word_reg[1], word_reg[0]};
  reg     [         7:0] at_or_before;
  reg     [         7:0] in_beat;
  reg     [         1:0] entry_lane                          [      0:7];
  integer                index;

  always @(*) begin
    for (index = 0; index < 2 * PER_WORD; index = index + 1) begin
      at_or_before[index] = (window[index*ENTRY_W+2+:POS_W] <= position_reg);
      in_beat[index]      = (window[index*ENTRY_W+2+:POS_W] == position_reg);
      entry_lane[index]   = window[index*ENTRY_W+:2];
    end
  end

  // Take the leading entries up to the first one past the beat
  reg     [PER_WORD-1:0] take;
  reg     [   LANES-1:0] defect_next;
  reg     [         2:0] taken;
  reg     [         2:0] position_index;
  reg                    chain;
  integer                head;

  always @(*) begin
    defect_next = {LANES{1'b0}};
    taken = 3'd0;
    chain = compare_reg;
    for (head = 0; head < PER_WORD; head = head + 1) begin
      position_index = {1'b0, head_reg} + head[2:0];
      chain = chain && (left_reg > {{(COUNT_W - 3) {1'b0}}, head[2:0]}) &&
          at_or_before[position_index];
      take[head] = chain;
      if (chain && in_beat[position_index]) begin
        defect_next[entry_lane[position_index]] = 1'b1;
      end
    end
    for (head = 0; head < PER_WORD; head = head + 1) begin
      taken = taken + {2'b00, take[head]};
    end
  end

  wire [2:0] head_sum = {1'b0, head_reg} + taken;
  wire       retire = head_sum[2];

  always @(posedge aclk) begin
    m_defect <= defect_next;
  end

  // Advance the window and land fetched words behind the held ones
  wire    [HELD_W-1:0] held_after = held_reg - {{(HELD_W - 1) {1'b0}}, retire};
  integer              queue;

  always @(posedge aclk) begin
    if (!aresetn) begin
      held_reg <= {HELD_W{1'b0}};
      head_reg <= 2'd0;
      left_reg <= {COUNT_W{1'b0}};
    end else if (frame_start) begin
      held_reg <= {HELD_W{1'b0}};
      head_reg <= 2'd0;
      left_reg <= entries;
    end else begin
      held_reg <= held_after + {{(HELD_W - 1) {1'b0}}, landing_reg};
      head_reg <= head_sum[1:0];
      left_reg <= left_reg - {{(COUNT_W - 3) {1'b0}}, taken};
    end
  end

  always @(posedge aclk) begin
    for (queue = 0; queue < SLOTS; queue = queue + 1) begin
      if (landing_reg && (held_after == queue[HELD_W-1:0])) begin
        word_reg[queue] <= landing_word;
      end else if (retire && (queue < SLOTS - 1)) begin
        word_reg[queue] <= word_reg[(queue+1)%SLOTS];
      end
    end
  end

endmodule
