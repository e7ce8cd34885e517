// Statistics accumulator mutant miter

module mutant_28 #(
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
    input wire                  aclk,
    input wire                  aresetn,
    input wire                  acc_bank,
    input wire                  s_valid,
    input wire                  s_sof,
    input wire                  s_eof,
    input wire [    TILE_W-1:0] s_tile,
    input wire [ 4*VALUE_W-1:0] s_s0,
    input wire [ 4*VALUE_W-1:0] s_dolp,
    input wire [           3:0] s_above,
    input wire [   4*BIN_W-1:0] s_bin,
    input wire [4*WEIGHT_W-1:0] s_weight,
    input wire [    WORD_W-1:0] mem_rd_data,
    input wire                  query_bank,
    input wire [    TILE_W-1:0] query_tile
);

  localparam OUT_W = 3 + 2 * BANK_W + 2 * ADDR_W + WORD_W + 2;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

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
  ) u_gold (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .acc_bank     (acc_bank),
      .s_valid      (s_valid),
      .s_sof        (s_sof),
      .s_eof        (s_eof),
      .s_tile       (s_tile),
      .s_s0         (s_s0),
      .s_dolp       (s_dolp),
      .s_above      (s_above),
      .s_bin        (s_bin),
      .s_weight     (s_weight),
      .mem_rd_en    (gold_out[0]),
      .mem_rd_sel   (gold_out[3+:BANK_W]),
      .mem_rd_addr  (gold_out[3+BANK_W+:ADDR_W]),
      .mem_rd_data  (mem_rd_data),
      .mem_wr_en    (gold_out[1]),
      .mem_wr_sel   (gold_out[3+BANK_W+ADDR_W+:BANK_W]),
      .mem_wr_addr  (gold_out[3+2*BANK_W+ADDR_W+:ADDR_W]),
      .mem_wr_data  (gold_out[3+2*BANK_W+2*ADDR_W+:WORD_W]),
      .query_bank   (query_bank),
      .query_tile   (query_tile),
      .query_touched(gold_out[2]),
      .frame_end    (gold_out[OUT_W-2]),
      .busy         (gold_out[OUT_W-1])
  );

  dpl_sts_acc_mutant #(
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
  ) u_mutant (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .acc_bank     (acc_bank),
      .s_valid      (s_valid),
      .s_sof        (s_sof),
      .s_eof        (s_eof),
      .s_tile       (s_tile),
      .s_s0         (s_s0),
      .s_dolp       (s_dolp),
      .s_above      (s_above),
      .s_bin        (s_bin),
      .s_weight     (s_weight),
      .mem_rd_en    (mutant_out[0]),
      .mem_rd_sel   (mutant_out[3+:BANK_W]),
      .mem_rd_addr  (mutant_out[3+BANK_W+:ADDR_W]),
      .mem_rd_data  (mem_rd_data),
      .mem_wr_en    (mutant_out[1]),
      .mem_wr_sel   (mutant_out[3+BANK_W+ADDR_W+:BANK_W]),
      .mem_wr_addr  (mutant_out[3+2*BANK_W+ADDR_W+:ADDR_W]),
      .mem_wr_data  (mutant_out[3+2*BANK_W+2*ADDR_W+:WORD_W]),
      .query_bank   (query_bank),
      .query_tile   (query_tile),
      .query_touched(mutant_out[2]),
      .frame_end    (mutant_out[OUT_W-2]),
      .busy         (mutant_out[OUT_W-1])
  );

  reg first = 1'b1;
  always @(posedge aclk) first <= 1'b0;

  // Start both copies in one arbitrary state with the reset asserted. The
  // registers are tied by name because each copy gets its own initial values.
  always @(*) begin
    if (first) begin
      assume (!aresetn);
      assume (u_gold.p1_valid_reg == u_mutant.p1_valid_reg);
      assume (u_gold.p1_sof_reg == u_mutant.p1_sof_reg);
      assume (u_gold.p1_eof_reg == u_mutant.p1_eof_reg);
      assume (u_gold.p1_bank_reg == u_mutant.p1_bank_reg);
      assume (u_gold.p1_tile_reg == u_mutant.p1_tile_reg);
      assume (u_gold.p1_s0_reg == u_mutant.p1_s0_reg);
      assume (u_gold.p1_dolp_reg == u_mutant.p1_dolp_reg);
      assume (u_gold.p1_above_reg == u_mutant.p1_above_reg);
      assume (u_gold.p1_bin_reg == u_mutant.p1_bin_reg);
      assume (u_gold.p1_weight_reg == u_mutant.p1_weight_reg);
      assume (u_gold.last_tile_reg == u_mutant.last_tile_reg);
      assume (u_gold.touched_reg == u_mutant.touched_reg);
      assume (u_gold.p2_valid_reg == u_mutant.p2_valid_reg);
      assume (u_gold.p2_eof_reg == u_mutant.p2_eof_reg);
      assume (u_gold.p2_bank_reg == u_mutant.p2_bank_reg);
      assume (u_gold.p2_seg_start_reg == u_mutant.p2_seg_start_reg);
      assume (u_gold.p2_read_reg == u_mutant.p2_read_reg);
      assume (u_gold.p2_tile_reg == u_mutant.p2_tile_reg);
      assume (u_gold.p2_s0_pair_reg == u_mutant.p2_s0_pair_reg);
      assume (u_gold.p2_dolp_pair_reg == u_mutant.p2_dolp_pair_reg);
      assume (u_gold.p2_above_reg == u_mutant.p2_above_reg);
      assume (u_gold.p2_bin_reg == u_mutant.p2_bin_reg);
      assume (u_gold.p2_merged_reg == u_mutant.p2_merged_reg);
      assume (u_gold.p3_valid_reg == u_mutant.p3_valid_reg);
      assume (u_gold.p3_eof_reg == u_mutant.p3_eof_reg);
      assume (u_gold.p3_bank_reg == u_mutant.p3_bank_reg);
      assume (u_gold.p3_seg_start_reg == u_mutant.p3_seg_start_reg);
      assume (u_gold.p3_read_reg == u_mutant.p3_read_reg);
      assume (u_gold.p3_tile_reg == u_mutant.p3_tile_reg);
      assume (u_gold.p3_s0_delta_reg == u_mutant.p3_s0_delta_reg);
      assume (u_gold.p3_dolp_delta_reg == u_mutant.p3_dolp_delta_reg);
      assume (u_gold.p3_count_delta_reg == u_mutant.p3_count_delta_reg);
      assume (u_gold.p3_hist_delta_reg == u_mutant.p3_hist_delta_reg);
      assume (u_gold.p3_word_reg == u_mutant.p3_word_reg);
      assume (u_gold.open_reg == u_mutant.open_reg);
      assume (u_gold.last_eof_reg == u_mutant.last_eof_reg);
      assume (u_gold.seg_bank_reg == u_mutant.seg_bank_reg);
      assume (u_gold.seg_tile_reg == u_mutant.seg_tile_reg);
      assume (u_gold.s0_low_reg == u_mutant.s0_low_reg);
      assume (u_gold.s0_high_reg == u_mutant.s0_high_reg);
      assume (u_gold.s0_carry_reg == u_mutant.s0_carry_reg);
      assume (u_gold.dolp_low_reg == u_mutant.dolp_low_reg);
      assume (u_gold.dolp_high_reg == u_mutant.dolp_high_reg);
      assume (u_gold.dolp_carry_reg == u_mutant.dolp_carry_reg);
      assume (u_gold.count_reg == u_mutant.count_reg);
      assume (u_gold.hist_reg == u_mutant.hist_reg);
      assume (u_gold.frame_end == u_mutant.frame_end);
    end
  end

  // Compare every output in every cycle
  always @(*) begin
    assert (gold_out == mutant_out);
  end

  // Check that every other register agrees, and p1_sof_reg whenever it is
  // read. This strengthens the comparison so that it closes by induction.
  always @(*) begin
    assert (u_gold.p1_valid_reg == u_mutant.p1_valid_reg);
    assert (u_gold.p1_eof_reg == u_mutant.p1_eof_reg);
    assert (u_gold.p1_bank_reg == u_mutant.p1_bank_reg);
    assert (u_gold.p1_tile_reg == u_mutant.p1_tile_reg);
    assert (u_gold.p1_s0_reg == u_mutant.p1_s0_reg);
    assert (u_gold.p1_dolp_reg == u_mutant.p1_dolp_reg);
    assert (u_gold.p1_above_reg == u_mutant.p1_above_reg);
    assert (u_gold.p1_bin_reg == u_mutant.p1_bin_reg);
    assert (u_gold.p1_weight_reg == u_mutant.p1_weight_reg);
    assert (u_gold.last_tile_reg == u_mutant.last_tile_reg);
    assert (u_gold.touched_reg == u_mutant.touched_reg);
    assert (u_gold.p2_valid_reg == u_mutant.p2_valid_reg);
    assert (u_gold.p2_eof_reg == u_mutant.p2_eof_reg);
    assert (u_gold.p2_bank_reg == u_mutant.p2_bank_reg);
    assert (u_gold.p2_seg_start_reg == u_mutant.p2_seg_start_reg);
    assert (u_gold.p2_read_reg == u_mutant.p2_read_reg);
    assert (u_gold.p2_tile_reg == u_mutant.p2_tile_reg);
    assert (u_gold.p2_s0_pair_reg == u_mutant.p2_s0_pair_reg);
    assert (u_gold.p2_dolp_pair_reg == u_mutant.p2_dolp_pair_reg);
    assert (u_gold.p2_above_reg == u_mutant.p2_above_reg);
    assert (u_gold.p2_bin_reg == u_mutant.p2_bin_reg);
    assert (u_gold.p2_merged_reg == u_mutant.p2_merged_reg);
    assert (u_gold.p3_valid_reg == u_mutant.p3_valid_reg);
    assert (u_gold.p3_eof_reg == u_mutant.p3_eof_reg);
    assert (u_gold.p3_bank_reg == u_mutant.p3_bank_reg);
    assert (u_gold.p3_seg_start_reg == u_mutant.p3_seg_start_reg);
    assert (u_gold.p3_read_reg == u_mutant.p3_read_reg);
    assert (u_gold.p3_tile_reg == u_mutant.p3_tile_reg);
    assert (u_gold.p3_s0_delta_reg == u_mutant.p3_s0_delta_reg);
    assert (u_gold.p3_dolp_delta_reg == u_mutant.p3_dolp_delta_reg);
    assert (u_gold.p3_count_delta_reg == u_mutant.p3_count_delta_reg);
    assert (u_gold.p3_hist_delta_reg == u_mutant.p3_hist_delta_reg);
    assert (u_gold.p3_word_reg == u_mutant.p3_word_reg);
    assert (u_gold.open_reg == u_mutant.open_reg);
    assert (u_gold.last_eof_reg == u_mutant.last_eof_reg);
    assert (u_gold.seg_bank_reg == u_mutant.seg_bank_reg);
    assert (u_gold.seg_tile_reg == u_mutant.seg_tile_reg);
    assert (u_gold.s0_low_reg == u_mutant.s0_low_reg);
    assert (u_gold.s0_high_reg == u_mutant.s0_high_reg);
    assert (u_gold.s0_carry_reg == u_mutant.s0_carry_reg);
    assert (u_gold.dolp_low_reg == u_mutant.dolp_low_reg);
    assert (u_gold.dolp_high_reg == u_mutant.dolp_high_reg);
    assert (u_gold.dolp_carry_reg == u_mutant.dolp_carry_reg);
    assert (u_gold.count_reg == u_mutant.count_reg);
    assert (u_gold.hist_reg == u_mutant.hist_reg);
    assert (u_gold.frame_end == u_mutant.frame_end);
    if (u_gold.p1_valid_reg) begin
      assert (u_gold.p1_sof_reg == u_mutant.p1_sof_reg);
    end
  end

  // Show that the copies do part and that a frame's last segment is written
  always @(*) begin
    if (!first) begin
      cover (u_gold.p1_sof_reg != u_mutant.p1_sof_reg);
      cover (gold_out[OUT_W-2]);
    end
  end

endmodule
