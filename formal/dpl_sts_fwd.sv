// Statistics forwarding proof harness

module dpl_sts_fwd (
    input logic clk,

    // Free beats, constrained below to the raster order of the tile grid
    input logic       s_valid,
    input logic       s_sof,
    input logic       s_eof,
    input logic [2:0] s_col,
    input logic [0:0] s_row,
    input logic [3:0] s_s0,
    input logic [3:0] s_dolp,
    input logic [3:0] s_above,
    input logic [3:0] s_bin,
    input logic [3:0] s_weight,

    // Held for the whole run
    input logic       acc_bank,
    input logic [3:0] probe_tile,

    // Words of tiles other than the probed one
    input logic [21:0] other_word
);

  // Small grid: 2 x 8 tiles, a pair of columns a bank, lines of four to
  // eight segments, narrow sums that wrap
  localparam ROW_W = 1;
  localparam COL_W = 3;
  localparam BANK_W = 2;
  localparam VALUE_W = 1;
  localparam WEIGHT_W = 1;
  localparam BIN_W = 1;
  localparam SUM_W = 5;
  localparam LOW_W = 3;
  localparam COUNT_W = 4;
  localparam HIST_W = 4;
  localparam TILE_W = ROW_W + COL_W;
  localparam BINS = 1 << BIN_W;
  localparam ADDR_W = 1 + TILE_W - BANK_W;
  localparam WORD_W = 2 * SUM_W + COUNT_W + BINS * HIST_W;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic aresetn;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  assign aresetn = !init;

  // Track the frame and the last beat's tile
  logic       in_frame = 1'b0;
  logic [2:0] last_col = 3'd0;
  logic [0:0] last_row = 1'b0;
  logic       bank_held = 1'b0;
  logic [3:0] probe_held = 4'd0;
  logic       busy;

  always_ff @(posedge clk) begin
    bank_held  <= acc_bank;
    probe_held <= probe_tile;
    if (s_valid) begin
      in_frame <= !s_eof;
      last_col <= s_col;
      last_row <= s_row;
    end
  end

  wire same_tile = (s_col == last_col) && (s_row == last_row);
  wire next_tile = (s_row == last_row) && (last_col != 3'd7) &&
      ((s_col == last_col + 3'd1) || (last_col <= 3'd5 && s_col == last_col + 3'd2));
  wire next_line = (last_col == 3'd7) && (s_col <= 3'd1) && (s_row >= last_row);

  // Constrain the beats
  always_comb begin
    if (!aresetn) begin
      assume (!s_valid);
    end
    if (!init) begin
      assume (acc_bank == bank_held);
      assume (probe_tile == probe_held);
    end
    if (s_valid && !in_frame) begin
      assume (s_sof && s_col <= 3'd1 && s_row == 1'b0 && !busy);
    end
    if (s_valid && in_frame) begin
      assume (!s_sof && (same_tile || next_tile || next_line));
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

  // Plain reference of the probed tile's sums in the frame
  logic [  SUM_W-1:0] ref_s0;
  logic [  SUM_W-1:0] ref_dolp;
  logic [COUNT_W-1:0] ref_count;
  logic [ HIST_W-1:0] ref_hist0;
  logic [ HIST_W-1:0] ref_hist1;
  logic [  SUM_W-1:0] beat_s0;
  logic [  SUM_W-1:0] beat_dolp;
  logic [COUNT_W-1:0] beat_count;
  logic [ HIST_W-1:0] beat_hist0;
  logic [ HIST_W-1:0] beat_hist1;

  always_comb begin
    beat_s0    = '0;
    beat_dolp  = '0;
    beat_count = '0;
    beat_hist0 = '0;
    beat_hist1 = '0;
    for (int lane = 0; lane < 4; lane++) begin
      beat_s0    = beat_s0 + SUM_W'(s_s0[VALUE_W*lane+:VALUE_W]);
      beat_dolp  = beat_dolp + SUM_W'(s_dolp[VALUE_W*lane+:VALUE_W]);
      beat_count = beat_count + COUNT_W'(s_above[lane]);
      if (s_bin[lane]) begin
        beat_hist1 = beat_hist1 + HIST_W'(s_weight[WEIGHT_W*lane+:WEIGHT_W]);
      end else begin
        beat_hist0 = beat_hist0 + HIST_W'(s_weight[WEIGHT_W*lane+:WEIGHT_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_valid && s_sof) begin
      ref_s0    <= '0;
      ref_dolp  <= '0;
      ref_count <= '0;
      ref_hist0 <= '0;
      ref_hist1 <= '0;
    end
    if (s_valid && {s_row, s_col} == probe_tile) begin
      ref_s0    <= (s_sof ? '0 : ref_s0) + beat_s0;
      ref_dolp  <= (s_sof ? '0 : ref_dolp) + beat_dolp;
      ref_count <= (s_sof ? '0 : ref_count) + beat_count;
      ref_hist0 <= (s_sof ? '0 : ref_hist0) + beat_hist0;
      ref_hist1 <= (s_sof ? '0 : ref_hist1) + beat_hist1;
    end
  end

  wire [WORD_W-1:0] probe_ref = {ref_hist1, ref_hist0, ref_count, ref_dolp, ref_s0};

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
