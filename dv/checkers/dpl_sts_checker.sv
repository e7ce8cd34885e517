// Tile statistics checker

module dpl_sts_checker #(
    parameter BANK_W = 2,
    parameter ADDR_W = 7,
    parameter WORD_W = 918
) (
    input logic aclk,
    input logic aresetn,

    // Beats and their gated lane figures
    input logic        s_valid,
    input logic        s_sof,
    input logic        s_eol,
    input logic        s_eof,
    input logic [ 7:0] tile,
    input logic [63:0] lane_s0,
    input logic [63:0] lane_dolp,
    input logic [ 3:0] lane_above,
    input logic [19:0] lane_bin,
    input logic [31:0] lane_weight,

    // Tile memory requests
    input logic                   acc_rd_en,
    input logic [     BANK_W-1:0] acc_rd_sel,
    input logic                   acc_wr_en,
    input logic [     BANK_W-1:0] acc_wr_sel,
    input logic [     ADDR_W-1:0] acc_wr_addr,
    input logic [     WORD_W-1:0] acc_wr_data,
    input logic                   out_rd_en,
    input logic [     BANK_W-1:0] out_rd_sel,
    input logic [(1<<BANK_W)-1:0] mem_busy,

    // Accumulator pipeline
    input logic         read_slot,
    input logic         p1_valid,
    input logic [  8:0] p1_location,
    input logic [  7:0] last_tile,
    input logic         p2_valid,
    input logic         p2_seg_start,
    input logic [  8:0] p2_location,
    input logic         p3_valid,
    input logic         p3_seg_start,
    input logic [  8:0] p3_location,
    input logic         open,
    input logic         last_eof,
    input logic [  8:0] seg_location,
    input logic         acc_busy,
    input logic         acc_frame_end,
    input logic [511:0] touched,

    // Row stepping
    input logic line_start,
    input logic row_settled,
    input logic [12:0] width,

    // Banks and frames
    input logic       acc_bank,
    input logic       pub_bank,
    input logic       published,
    input logic       overrun,
    input logic [1:0] sts_ends,
    input logic [1:0] map_ends,

    // Window reads
    input logic rd_en,
    input logic rd_valid,
    input logic read_pending,
    input logic read_fetched
);

  localparam TILES = 256;
  localparam BINS = 32;
  localparam SUM_W = 34;
  localparam COUNT_W = 18;
  localparam HIST_W = 26;
  localparam READ_LIMIT = 12;

  // Keep a plain per-tile reference of each bank's frame, indexed by bank and
  // tile
  logic [  SUM_W-1:0] ref_s0                        [2*TILES];
  logic [  SUM_W-1:0] ref_dolp                      [2*TILES];
  logic [COUNT_W-1:0] ref_count                     [2*TILES];
  logic [ HIST_W-1:0] ref_hist                      [2*TILES] [BINS];

  wire  [        8:0] beat_entry = {acc_bank, tile};

  always_ff @(posedge aclk) begin
    if (s_valid) begin
      if (s_sof) begin
        for (int t = 0; t < TILES; t++) begin
          ref_s0[{acc_bank, t[7:0]}]    <= '0;
          ref_dolp[{acc_bank, t[7:0]}]  <= '0;
          ref_count[{acc_bank, t[7:0]}] <= '0;
          for (int b = 0; b < BINS; b++) begin
            ref_hist[{acc_bank, t[7:0]}][b] <= '0;
          end
        end
      end
      begin
        logic [  SUM_W-1:0] s0_sum;
        logic [  SUM_W-1:0] dolp_sum;
        logic [COUNT_W-1:0] count_sum;
        logic [ HIST_W-1:0] hist_sum  [BINS];
        s0_sum    = s_sof ? '0 : ref_s0[beat_entry];
        dolp_sum  = s_sof ? '0 : ref_dolp[beat_entry];
        count_sum = s_sof ? '0 : ref_count[beat_entry];
        for (int b = 0; b < BINS; b++) begin
          hist_sum[b] = s_sof ? '0 : ref_hist[beat_entry][b];
        end
        for (int l = 0; l < 4; l++) begin
          s0_sum += SUM_W'(lane_s0[16*l+:16]);
          dolp_sum += SUM_W'(lane_dolp[16*l+:16]);
          count_sum += COUNT_W'(lane_above[l]);
          hist_sum[lane_bin[5*l+:5]] += HIST_W'(lane_weight[8*l+:8]);
        end
        ref_s0[beat_entry]    <= s0_sum;
        ref_dolp[beat_entry]  <= dolp_sum;
        ref_count[beat_entry] <= count_sum;
        for (int b = 0; b < BINS; b++) begin
          ref_hist[beat_entry][b] <= hist_sum[b];
        end
      end
    end
  end

  function automatic logic [WORD_W-1:0] ref_word(input logic [8:0] entry);
    logic [WORD_W-1:0] word;
    word = '0;
    word[0+:SUM_W] = ref_s0[entry];
    word[SUM_W+:SUM_W] = ref_dolp[entry];
    word[2*SUM_W+:COUNT_W] = ref_count[entry];
    for (int b = 0; b < BINS; b++) begin
      word[2*SUM_W+COUNT_W+b*HIST_W+:HIST_W] = ref_hist[entry][b];
    end
    return word;
  endfunction

  wire [8:0] write_entry = {acc_wr_addr[ADDR_W-1], acc_wr_addr[ADDR_W-2:1], acc_wr_sel, acc_wr_addr[0]};

  // Mark write-backs of a discarded frame whose bank a newer frame has
  // already cleared. A beat reaches the add stage three cycles after it
  // comes in.
  longint unsigned now;
  longint unsigned sof_cycle[2];
  longint unsigned segment_cycle;
  longint unsigned eof_cycle;
  logic eof_bank;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      now <= 0;
      sof_cycle <= '{0, 0};
      segment_cycle <= 0;
      eof_cycle <= 0;
      eof_bank <= 1'b0;
    end else begin
      now <= now + 1;
      if (s_valid && s_sof) begin
        sof_cycle[acc_bank] <= now;
      end
      if (s_valid && s_eof) begin
        eof_cycle <= now;
        eof_bank  <= acc_bank;
      end
      if (p3_valid && p3_seg_start) begin
        segment_cycle <= now - 3;
      end
    end
  end

  wire  stale_write = sof_cycle[acc_wr_addr[ADDR_W-1]] > segment_cycle;

  // Look for a tile with pixels that is not marked touched, at frame ends
  // while no newer frame has started in that bank
  logic untouched_empty;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      untouched_empty <= 1'b1;
    end else if (acc_frame_end) begin
      untouched_empty <= 1'b1;
      if (sof_cycle[eof_bank] < eof_cycle) begin
        for (int t = 0; t < TILES; t++) begin
          if (!touched[{eof_bank, t[7:0]}] && ref_word({eof_bank, t[7:0]}) != '0) begin
            untouched_empty <= 1'b0;
          end
        end
      end
    end
  end

  default clocking cb @(posedge aclk);
  endclocking
  // Properties that look back a cycle restart after a reset
  logic in_reset_reg;

  always_ff @(posedge aclk) in_reset_reg <= !aresetn;

  default disable iff (!aresetn || in_reset_reg);

  // Input stream shape
  assert_eof_eol :
  assert property (s_valid && s_eof |-> s_eol)
  else $error("%m: frame ends inside a line");

  assert_frame_width :
  assert property (s_valid |-> width >= 13'd64)
  else $error("%m: frame narrower than the specification's 64 pixels");

  assert_row_settled :
  assert property (s_valid && line_start && !s_sof |-> row_settled)
  else $error("%m: tile row not settled at a line start");

  // The accumulating bank moves only at a frame's last beat
  assert_bank_moves_at_eof :
  assert property ($changed(acc_bank) |-> $past(s_valid && s_eof))
  else $error("%m: accumulating bank changed inside a frame");

  assert_tail_drains :
  assert property (s_valid && s_eof ##1 !s_valid [* 5] |-> !acc_busy)
  else $error("%m: frame tail not written back within five cycles");

  // Single-port tile memories
  assert_read_write_apart :
  assert property (acc_rd_en && acc_wr_en |-> acc_rd_sel != acc_wr_sel)
  else $error("%m: read and write-back meet on column bank %0d", acc_rd_sel);

  assert_window_read_free :
  assert property (out_rd_en |-> !mem_busy[out_rd_sel])
  else $error("%m: window read on a busy column bank");

  // The write-back comes two cycles after the read slot of the next segment,
  // or after the frame's last beat
  assert_write_back_lag :
  assert property (acc_wr_en |-> (p3_valid && $past(read_slot, 2)) || (!p3_valid && last_eof))
  else $error("%m: write-back not tied to a segment start");

  // Forwarding
  assert_forward_same_tile :
  assert property (p3_valid && !p3_seg_start |-> open && p3_location == seg_location)
  else $error("%m: forwarded beat of another tile");

  assert_segment_written :
  assert property (p3_valid && p3_seg_start && open |-> acc_wr_en)
  else $error("%m: open segment dropped");

  // Lemmas of the forwarding proof: stage registers keep the last beat that
  // passed, and a segment starts exactly where the tile changes
  assert_stage_copies :
  assert property (last_tile == p2_location[7:0] &&
                   (p1_valid || p1_location == p2_location) &&
                   (p2_valid || !p3_valid || p2_location == p3_location) &&
                   (p3_valid || !open || p3_location == seg_location))
  else $error("%m: a stage register lost the last beat that passed it");

  assert_segment_starts :
  assert property ((!p3_valid || !open || p3_seg_start == (p3_location != seg_location)) &&
                   (!p2_valid || !p3_valid || p2_seg_start == (p2_location != p3_location)) &&
                   (!p2_valid || p3_valid || !open || p2_seg_start == (p2_location != seg_location)))
  else $error("%m: segment start does not match a change of tile");

  assert_no_stale_read :
  assert property (acc_rd_en |-> !(open && seg_location == p1_location) &&
                   !(p2_valid && p2_location == p1_location) &&
                   !(p3_valid && p3_location == p1_location))
  else $error("%m: tile read while its sums are still in flight");

  assert_write_back_value :
  assert property (acc_wr_en && !stale_write |-> acc_wr_data == ref_word(write_entry))
  else
    $error("%m: tile %0d written back with sums that differ from the reference", write_entry[7:0]);

  assert_write_bank :
  assert property (acc_wr_en && acc_wr_addr[ADDR_W-1] != acc_bank |-> now - eof_cycle <= 6)
  else $error("%m: write-back to the other bank long after the frame's end");

  assert_untouched_empty :
  assert property (acc_frame_end |=> untouched_empty)
  else $error("%m: a tile with pixels is not marked touched at frame end");

  // Banks
  assert_banks_apart :
  assert property (published |-> pub_bank != acc_bank)
  else $error("%m: published bank is also accumulating");

  assert_overrun_kept :
  assert property (overrun |-> published)
  else $error("%m: overrun without a published bank");

  assert_retire_count :
  assert property (sts_ends <= 2'd2 && map_ends <= 2'd2)
  else $error("%m: more than two frames waiting to retire");

  // Window reads
  assert_one_read :
  assert property (rd_en |-> !read_pending && !read_fetched)
  else $error("%m: window read while one is in flight");

  assert_read_answered :
  assert property (rd_en |-> ##[1:READ_LIMIT] rd_valid)
  else $error("%m: window read not answered in %0d cycles", READ_LIMIT);

endmodule

bind dpl_sts dpl_sts_checker u_sts_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .s_valid      (s_valid),
    .s_sof        (s_sof),
    .s_eol        (s_eol),
    .s_eof        (s_eof),
    .tile         ({tile_row, tile_col}),
    .lane_s0      (lane_s0),
    .lane_dolp    (lane_dolp),
    .lane_above   (lane_above),
    .lane_bin     (lane_bin),
    .lane_weight  (lane_weight),
    .acc_rd_en    (acc_rd_en),
    .acc_rd_sel   (acc_rd_sel),
    .acc_wr_en    (acc_wr_en),
    .acc_wr_sel   (acc_wr_sel),
    .acc_wr_addr  (acc_wr_addr),
    .acc_wr_data  (acc_wr_data),
    .out_rd_en    (out_rd_en),
    .out_rd_sel   (out_rd_sel),
    .mem_busy     (mem_busy),
    .read_slot    (u_acc.p1_valid_reg && u_acc.seg_start),
    .p1_valid     (u_acc.p1_valid_reg),
    .p1_location  ({u_acc.p1_bank_reg, u_acc.p1_tile_reg}),
    .last_tile    (u_acc.last_tile_reg),
    .p2_valid     (u_acc.p2_valid_reg),
    .p2_seg_start (u_acc.p2_seg_start_reg),
    .p2_location  ({u_acc.p2_bank_reg, u_acc.p2_tile_reg}),
    .p3_valid     (u_acc.p3_valid_reg),
    .p3_seg_start (u_acc.p3_seg_start_reg),
    .p3_location  ({u_acc.p3_bank_reg, u_acc.p3_tile_reg}),
    .open         (u_acc.open_reg),
    .last_eof     (u_acc.last_eof_reg),
    .seg_location ({u_acc.seg_bank_reg, u_acc.seg_tile_reg}),
    .acc_busy     (acc_busy),
    .acc_frame_end(acc_frame_end),
    .touched      (u_acc.touched_reg),
    .line_start   (u_pos.line_start),
    .row_settled  (u_pos.work_done),
    .width        (act_width),
    .acc_bank     (acc_bank_reg),
    .pub_bank     (pub_bank_reg),
    .published    (published),
    .overrun      (overrun),
    .sts_ends     (sts_ends_reg),
    .map_ends     (map_ends_reg),
    .rd_en        (rd_en),
    .rd_valid     (rd_valid),
    .read_pending (u_read.pending_reg),
    .read_fetched (u_read.fetched_reg)
);
