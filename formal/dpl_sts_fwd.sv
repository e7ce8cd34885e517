// Statistics forwarding proof harness

module dpl_sts_fwd #(
    parameter ROW_W  = 1,
    parameter COL_W  = 4,
    parameter TILE_W = ROW_W + COL_W
) (
    input logic clk,

    // Free beats, constrained below to the raster order of the tile grid
    input logic             s_valid,
    input logic             s_sof,
    input logic             s_eof,
    input logic [COL_W-1:0] s_col,
    input logic [ROW_W-1:0] s_row,
    input logic [      3:0] s_s0,
    input logic [      3:0] s_dolp,
    input logic [      3:0] s_above,
    input logic [      3:0] s_bin,
    input logic [      3:0] s_weight,

    // Held for the whole run
    input logic              acc_bank,
    input logic [TILE_W-1:0] probe_tile,

    // Words of tiles other than the probed one
    input logic [21:0] other_word
);

  // Small grid: 2 rows of the full 16 columns, a pair of columns a bank,
  // lines of 8 to 16 segments, narrow sums that wrap
  localparam BANK_W = 2;
  localparam VALUE_W = 1;
  localparam WEIGHT_W = 1;
  localparam BIN_W = 1;
  localparam SUM_W = 5;
  localparam LOW_W = 3;
  localparam COUNT_W = 4;
  localparam HIST_W = 4;
  localparam BINS = 1 << BIN_W;
  localparam ADDR_W = 1 + TILE_W - BANK_W;
  localparam WORD_W = 2 * SUM_W + COUNT_W + BINS * HIST_W;
  localparam MERGE_W = WEIGHT_W + 2;
  localparam [COL_W-1:0] LAST_COL = {COL_W{1'b1}};

  // Reset in the first cycle only
  logic init = 1'b1;
  logic aresetn;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  assign aresetn = !init;

  // A beat's tile follows the previous one in raster order: the same tile,
  // one or two columns on, or a new line from the last column
  function automatic logic follows(input logic [TILE_W-1:0] previous, input logic [TILE_W-1:0] tile);
    logic [COL_W-1:0] previous_col;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] previous_row;
    logic [ROW_W-1:0] row;
    {previous_row, previous_col} = previous;
    {row, col} = tile;
    return (tile == previous) ||
        (row == previous_row && previous_col != LAST_COL &&
         (col == previous_col + 1'b1 || (previous_col < LAST_COL - 1'b1 && col == previous_col + 2'd2))) ||
        (previous_col == LAST_COL && col <= 1 && row >= previous_row);
  endfunction

  // Track the frame and the last beat's tile
  logic              in_frame = 1'b0;
  logic [COL_W-1:0]  last_col = '0;
  logic [ROW_W-1:0]  last_row = '0;
  logic              bank_held = 1'b0;
  logic [TILE_W-1:0] probe_held = '0;
  logic              busy;

  always_ff @(posedge clk) begin
    bank_held  <= acc_bank;
    probe_held <= probe_tile;
    if (s_valid) begin
      in_frame <= !s_eof;
      last_col <= s_col;
      last_row <= s_row;
    end
  end

  // Constrain the beats
  always_comb begin
    if (!aresetn) begin
      assume (!s_valid);
    end
    if (!init) begin
      assume (acc_bank == bank_held);
      assume (probe_tile == probe_held);
    end
    // Start a frame only once the last one has left the accumulator. Frames
    // that follow without a gap are left to the unit testbench.
    if (s_valid && !in_frame) begin
      assume (s_sof && s_col <= 1 && s_row == '0 && !busy);
    end
    if (s_valid && in_frame) begin
      assume (!s_sof && follows({last_row, last_col}, {s_row, s_col}));
    end
  end

  // Accumulator under proof
  logic              mem_rd_en;
  logic [BANK_W-1:0] mem_rd_sel;
  logic [ADDR_W-1:0] mem_rd_addr;
  logic [WORD_W-1:0] mem_rd_data;
  logic              mem_wr_en;
  logic [BANK_W-1:0] mem_wr_sel;
  logic [ADDR_W-1:0] mem_wr_addr;
  logic [WORD_W-1:0] mem_wr_data;
  logic              query_touched;
  logic              frame_end;

  dpl_sts_acc #(
      .ROW_W   (ROW_W),
      .COL_W   (COL_W),
      .BANK_W  (BANK_W),
      .VALUE_W (VALUE_W),
      .WEIGHT_W(WEIGHT_W),
      .BIN_W   (BIN_W),
      .SUM_W   (SUM_W),
      .LOW_W   (LOW_W),
      .COUNT_W (COUNT_W),
      .HIST_W  (HIST_W)
  ) u_acc (
      .aclk         (clk),
      .aresetn      (aresetn),
      .acc_bank     (acc_bank),
      .s_valid      (s_valid),
      .s_sof        (s_sof),
      .s_eof        (s_eof),
      .s_tile       ({s_row, s_col}),
      .s_s0         (s_s0),
      .s_dolp       (s_dolp),
      .s_above      (s_above),
      .s_bin        (s_bin),
      .s_weight     (s_weight),
      .mem_rd_en    (mem_rd_en),
      .mem_rd_sel   (mem_rd_sel),
      .mem_rd_addr  (mem_rd_addr),
      .mem_rd_data  (mem_rd_data),
      .mem_wr_en    (mem_wr_en),
      .mem_wr_sel   (mem_wr_sel),
      .mem_wr_addr  (mem_wr_addr),
      .mem_wr_data  (mem_wr_data),
      .query_bank   (acc_bank),
      .query_tile   (probe_tile),
      .query_touched(query_touched),
      .frame_end    (frame_end),
      .busy         (busy)
  );

  // Keep the probed tile's word in this bank. Every other read returns free
  // data, so the proof holds for whatever the other tiles hold.
  wire [TILE_W:0] probe_location = {
    probe_tile[BANK_W:1], acc_bank, probe_tile[TILE_W-1:BANK_W+1], probe_tile[0]
  };
  wire [TILE_W:0] read_location = {mem_rd_sel, mem_rd_addr};
  wire [TILE_W:0] write_location = {mem_wr_sel, mem_wr_addr};
  logic [WORD_W-1:0] probe_word;
  logic [WORD_W-1:0] read_word;

  always_ff @(posedge clk) begin
    if (mem_rd_en) begin
      read_word <= (read_location == probe_location) ? probe_word : other_word;
    end
    if (mem_wr_en && write_location == probe_location) begin
      probe_word <= mem_wr_data;
    end
  end

  assign mem_rd_data = read_word;

  // Plain sums of one beat's four lanes, in the word's field order
  function automatic logic [WORD_W-1:0] beat_word(input logic [3:0] s0, input logic [3:0] dolp,
                                                  input logic [3:0] above, input logic [3:0] lane_bin,
                                                  input logic [3:0] weight);
    logic [SUM_W-1:0] s0_sum;
    logic [SUM_W-1:0] dolp_sum;
    logic [COUNT_W-1:0] count_sum;
    logic [HIST_W-1:0] hist_sum[BINS];
    s0_sum = '0;
    dolp_sum = '0;
    count_sum = '0;
    hist_sum[0] = '0;
    hist_sum[1] = '0;
    for (int lane = 0; lane < 4; lane++) begin
      s0_sum = s0_sum + SUM_W'(s0[lane]);
      dolp_sum = dolp_sum + SUM_W'(dolp[lane]);
      count_sum = count_sum + COUNT_W'(above[lane]);
      hist_sum[lane_bin[lane]] = hist_sum[lane_bin[lane]] + HIST_W'(weight[lane]);
    end
    return {hist_sum[1], hist_sum[0], count_sum, dolp_sum, s0_sum};
  endfunction

  // Add two words field by field, each field wrapping on its own
  function automatic logic [WORD_W-1:0] word_add(input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b);
    logic [WORD_W-1:0] sum;
    sum[0+:SUM_W] = a[0+:SUM_W] + b[0+:SUM_W];
    sum[SUM_W+:SUM_W] = a[SUM_W+:SUM_W] + b[SUM_W+:SUM_W];
    sum[2*SUM_W+:COUNT_W] = a[2*SUM_W+:COUNT_W] + b[2*SUM_W+:COUNT_W];
    for (int b_index = 0; b_index < BINS; b_index++) begin
      sum[2*SUM_W+COUNT_W+b_index*HIST_W+:HIST_W] = a[2*SUM_W+COUNT_W+b_index*HIST_W+:HIST_W] +
          b[2*SUM_W+COUNT_W+b_index*HIST_W+:HIST_W];
    end
    return sum;
  endfunction

  // Plain reference of the probed tile's sums in the frame
  logic [WORD_W-1:0] probe_ref;
  wire  [WORD_W-1:0] input_word = beat_word(s_s0, s_dolp, s_above, s_bin, s_weight);

  always_ff @(posedge clk) begin
    if (s_valid && s_sof) begin
      probe_ref <= '0;
    end
    if (s_valid && {s_row, s_col} == probe_tile) begin
      probe_ref <= word_add(s_sof ? '0 : probe_ref, input_word);
    end
  end

  // Inductive invariants

  // Follow each beat's plain sums down the pipeline beside the accumulator
  wire [WORD_W-1:0] p1_plain = beat_word(
      u_acc.p1_s0_reg, u_acc.p1_dolp_reg, u_acc.p1_above_reg, u_acc.p1_bin_reg, u_acc.p1_weight_reg
  );
  logic [WORD_W-1:0] p2_plain;
  logic [WORD_W-1:0] p3_plain;

  always_ff @(posedge clk) begin
    if (u_acc.p1_valid_reg) begin
      p2_plain <= p1_plain;
    end
    if (u_acc.p2_valid_reg) begin
      p3_plain <= p2_plain;
    end
  end

  // The accumulator's own view of the beats in its second and third stages
  wire [WORD_W-1:0] p2_delta = {
    HIST_W'(u_acc.hist_delta[2*MERGE_W-1:MERGE_W]),
    HIST_W'(u_acc.hist_delta[MERGE_W-1:0]),
    COUNT_W'(u_acc.p2_above_reg[0]) + COUNT_W'(u_acc.p2_above_reg[1]) +
        COUNT_W'(u_acc.p2_above_reg[2]) + COUNT_W'(u_acc.p2_above_reg[3]),
    SUM_W'(u_acc.p2_dolp_pair_reg[3:2]) + SUM_W'(u_acc.p2_dolp_pair_reg[1:0]),
    SUM_W'(u_acc.p2_s0_pair_reg[3:2]) + SUM_W'(u_acc.p2_s0_pair_reg[1:0])
  };
  wire [WORD_W-1:0] p3_delta = {
    HIST_W'(u_acc.p3_hist_delta_reg[2*MERGE_W-1:MERGE_W]),
    HIST_W'(u_acc.p3_hist_delta_reg[MERGE_W-1:0]),
    COUNT_W'(u_acc.p3_count_delta_reg),
    SUM_W'(u_acc.p3_dolp_delta_reg),
    SUM_W'(u_acc.p3_s0_delta_reg)
  };

  // Probed tile written back in this frame
  logic probe_written = 1'b0;

  always_ff @(posedge clk) begin
    if (s_valid && s_sof) begin
      probe_written <= 1'b0;
    end else if (aresetn && mem_wr_en && write_location == probe_location) begin
      probe_written <= 1'b1;
    end
  end

  // Any beat since reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    if (s_valid) begin
      started <= 1'b1;
    end
  end

  // Locations of the stages and of the open segment
  wire [TILE_W:0] probe_entry = {acc_bank, probe_tile};
  wire [TILE_W:0] p1_entry = {u_acc.p1_bank_reg, u_acc.p1_tile_reg};
  wire [TILE_W:0] p2_entry = {u_acc.p2_bank_reg, u_acc.p2_tile_reg};
  wire [TILE_W:0] p3_entry = {u_acc.p3_bank_reg, u_acc.p3_tile_reg};
  wire [TILE_W:0] seg_entry = {u_acc.seg_bank_reg, u_acc.seg_tile_reg};
  wire p1_probe = u_acc.p1_valid_reg && p1_entry == probe_entry;
  wire p2_probe = u_acc.p2_valid_reg && p2_entry == probe_entry;
  wire p3_probe = u_acc.p3_valid_reg && p3_entry == probe_entry;
  wire open_probe = u_acc.open_reg && seg_entry == probe_entry;

  // Sums of the probed tile still in the pipeline
  wire [WORD_W-1:0] probe_base = open_probe ? mem_wr_data : (probe_written ? probe_word : '0);
  wire [WORD_W-1:0] probe_flight = word_add(
      word_add(p1_probe ? p1_plain : '0, p2_probe ? p2_plain : '0), p3_probe ? p3_plain : '0
  );

  always_comb begin
    if (aresetn) begin
      // Stage contents
      if (u_acc.p2_valid_reg) begin
        assert (p2_delta == p2_plain);
      end
      if (u_acc.p3_valid_reg) begin
        assert (p3_delta == p3_plain);
      end

      // Banks and register copies
      assert ((!u_acc.p1_valid_reg || u_acc.p1_bank_reg == acc_bank) &&
              (!u_acc.p2_valid_reg || u_acc.p2_bank_reg == acc_bank) &&
              (!u_acc.p3_valid_reg || u_acc.p3_bank_reg == acc_bank) &&
              (!u_acc.open_reg || u_acc.seg_bank_reg == acc_bank));
      assert (u_acc.last_tile_reg == u_acc.p2_tile_reg);
      assert (u_acc.p1_tile_reg == {last_row, last_col});
      if (started) begin
        assert (in_frame == !u_acc.p1_eof_reg);
        if (in_frame) begin
          assert (busy);
        end
      end else begin
        assert (!in_frame && !probe_written && u_acc.touched_reg == '0);
        assert (!u_acc.p1_valid_reg && !u_acc.p2_valid_reg && !u_acc.p3_valid_reg && !u_acc.open_reg);
      end

      // Frames never share the pipeline
      if (frame_end) begin
        assert (!u_acc.p1_valid_reg && !u_acc.p2_valid_reg && !u_acc.p3_valid_reg && !u_acc.open_reg);
      end
      if (u_acc.p1_valid_reg && u_acc.p1_sof_reg) begin
        assert (!u_acc.p2_valid_reg && !u_acc.p3_valid_reg && !u_acc.open_reg);
      end
      if (u_acc.open_reg && u_acc.last_eof_reg) begin
        assert (!u_acc.p1_valid_reg && !u_acc.p2_valid_reg && !u_acc.p3_valid_reg && !in_frame);
      end
      if (u_acc.p3_valid_reg && u_acc.p3_eof_reg) begin
        assert (!u_acc.p1_valid_reg && !u_acc.p2_valid_reg && !in_frame);
      end
      if (u_acc.p2_valid_reg && u_acc.p2_eof_reg) begin
        assert (!u_acc.p1_valid_reg && !in_frame);
      end

      // Consecutive beats in raster order, each stage against the beat before it
      if (u_acc.p3_valid_reg && !u_acc.p3_seg_start_reg) begin
        assert (u_acc.open_reg && u_acc.p3_tile_reg == u_acc.seg_tile_reg);
      end
      if (u_acc.p3_valid_reg && u_acc.open_reg) begin
        assert (follows(u_acc.seg_tile_reg, u_acc.p3_tile_reg));
        assert (u_acc.p3_seg_start_reg == (u_acc.p3_tile_reg != u_acc.seg_tile_reg));
        assert (!u_acc.last_eof_reg);
      end
      if (u_acc.p2_valid_reg && u_acc.p3_valid_reg) begin
        assert (follows(u_acc.p3_tile_reg, u_acc.p2_tile_reg));
        assert (u_acc.p2_seg_start_reg == (u_acc.p2_tile_reg != u_acc.p3_tile_reg));
        assert (!u_acc.p3_eof_reg);
      end
      if (u_acc.p2_valid_reg && !u_acc.p3_valid_reg && u_acc.open_reg) begin
        assert (follows(u_acc.seg_tile_reg, u_acc.p2_tile_reg));
        assert (u_acc.p2_seg_start_reg == (u_acc.p2_tile_reg != u_acc.seg_tile_reg));
      end
      if (u_acc.p2_valid_reg && !u_acc.p3_valid_reg && !u_acc.open_reg) begin
        assert (u_acc.p2_seg_start_reg && !u_acc.p2_read_reg);
      end
      if (u_acc.p3_valid_reg && !u_acc.open_reg) begin
        assert (u_acc.p3_seg_start_reg && !u_acc.p3_read_reg);
      end
      if (u_acc.p1_valid_reg && !u_acc.p1_sof_reg) begin
        assert (follows(u_acc.last_tile_reg, u_acc.p1_tile_reg));
      end
      if (!u_acc.p1_valid_reg) begin
        assert (u_acc.p1_tile_reg == u_acc.p2_tile_reg && u_acc.p1_eof_reg == u_acc.p2_eof_reg);
      end
      if (!u_acc.p2_valid_reg) begin
        assert (u_acc.p2_eof_reg == u_acc.p3_eof_reg);
      end
      if (!u_acc.p3_valid_reg && u_acc.open_reg) begin
        assert (u_acc.p3_eof_reg == u_acc.last_eof_reg);
      end
      if (!u_acc.p2_valid_reg && u_acc.p3_valid_reg) begin
        assert (u_acc.p2_tile_reg == u_acc.p3_tile_reg);
      end
      if (!u_acc.p2_valid_reg && !u_acc.p3_valid_reg && u_acc.open_reg) begin
        assert (u_acc.p2_tile_reg == u_acc.seg_tile_reg);
      end
      if (!u_acc.p3_valid_reg && u_acc.open_reg) begin
        assert (u_acc.p3_tile_reg == u_acc.seg_tile_reg);
      end

      // The probed tile's reads and its sums
      if (p2_probe && u_acc.p2_seg_start_reg) begin
        assert (u_acc.p2_read_reg == probe_written);
      end
      if (p3_probe && u_acc.p3_seg_start_reg) begin
        assert (u_acc.p3_read_reg == probe_written);
      end
      if (p2_probe && u_acc.p2_read_reg) begin
        assert (read_word == probe_word);
      end
      if (p3_probe && u_acc.p3_seg_start_reg && u_acc.p3_read_reg) begin
        assert (u_acc.p3_word_reg == probe_word);
      end
      if (!(u_acc.p1_valid_reg && u_acc.p1_sof_reg)) begin
        assert (u_acc.touched_reg[probe_entry] == (probe_written || open_probe || p2_probe || p3_probe));
      end
      if (started) begin
        assert (probe_ref == word_add(probe_base, probe_flight));
      end
    end
  end

  // Properties
  always_comb begin
    if (aresetn) begin
      if (mem_wr_en && write_location == probe_location) begin
        assert (mem_wr_data == probe_ref);
      end
      if (mem_rd_en && mem_wr_en) begin
        assert (mem_rd_sel != mem_wr_sel);
      end
      if (frame_end) begin
        assert (query_touched ? (probe_word == probe_ref) : (probe_ref == '0));
      end
    end
  end

  // Reachability
  logic probe_read = 1'b0;
  logic second_frame = 1'b0;

  always_ff @(posedge clk) begin
    if (aresetn && mem_rd_en && read_location == probe_location) begin
      probe_read <= 1'b1;
    end
    if (aresetn && frame_end) begin
      second_frame <= 1'b1;
    end
  end

  always_comb begin
    if (aresetn) begin
      cover (frame_end && query_touched && probe_tile[TILE_W-1]);
      cover (mem_rd_en && read_location == probe_location && mem_wr_en);
      cover (mem_wr_en && write_location == probe_location && probe_read);
      cover (frame_end && second_frame && query_touched);
    end
  end

endmodule
