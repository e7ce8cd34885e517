// Front-end sequencer mutant miter

`include "dpl_defs.vh"

module mutant_25 (
    input wire                aclk,
    input wire                aresetn,
    input wire                s_axis_video_tvalid,
    input wire [        63:0] s_axis_video_tdata,
    input wire [         0:0] s_axis_video_tuser,
    input wire                s_axis_video_tlast,
    input wire                cfg_enable,
    input wire [`DPL_X_W-1:0] nxt_width,
    input wire [`DPL_Y_W-1:0] nxt_height,
    input wire [`DPL_X_W-1:0] nxt_x0,
    input wire [`DPL_Y_W-2:0] nxt_y0,
    input wire                frame_retired,
    input wire                dma_entry_free,
    input wire                space_ok
);

  localparam OUT_W = 83;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  dpl_fe_seq u_gold (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .s_axis_video_tvalid(s_axis_video_tvalid),
      .s_axis_video_tready(gold_out[0]),
      .s_axis_video_tdata (s_axis_video_tdata),
      .s_axis_video_tuser (s_axis_video_tuser),
      .s_axis_video_tlast (s_axis_video_tlast),
      .cfg_enable         (cfg_enable),
      .nxt_width          (nxt_width),
      .nxt_height         (nxt_height),
      .nxt_x0             (nxt_x0),
      .nxt_y0             (nxt_y0),
      .frame_retired      (frame_retired),
      .dma_entry_free     (dma_entry_free),
      .space_ok           (space_ok),
      .fe_sof_accept      (gold_out[1]),
      .fe_frame_start     (gold_out[2]),
      .fe_err             (gold_out[8:3]),
      .fe_idle            (gold_out[9]),
      .m_valid            (gold_out[10]),
      .m_first            (gold_out[11]),
      .m_eol              (gold_out[12]),
      .m_last             (gold_out[13]),
      .m_pad              (gold_out[14]),
      .m_row_odd          (gold_out[15]),
      .m_data             (gold_out[79:16]),
      .m_walk             (gold_out[80]),
      .m_walk_first       (gold_out[81]),
      .m_walk_eol         (gold_out[82])
  );

  dpl_fe_seq_mutant u_mutant (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .s_axis_video_tvalid(s_axis_video_tvalid),
      .s_axis_video_tready(mutant_out[0]),
      .s_axis_video_tdata (s_axis_video_tdata),
      .s_axis_video_tuser (s_axis_video_tuser),
      .s_axis_video_tlast (s_axis_video_tlast),
      .cfg_enable         (cfg_enable),
      .nxt_width          (nxt_width),
      .nxt_height         (nxt_height),
      .nxt_x0             (nxt_x0),
      .nxt_y0             (nxt_y0),
      .frame_retired      (frame_retired),
      .dma_entry_free     (dma_entry_free),
      .space_ok           (space_ok),
      .fe_sof_accept      (mutant_out[1]),
      .fe_frame_start     (mutant_out[2]),
      .fe_err             (mutant_out[8:3]),
      .fe_idle            (mutant_out[9]),
      .m_valid            (mutant_out[10]),
      .m_first            (mutant_out[11]),
      .m_eol              (mutant_out[12]),
      .m_last             (mutant_out[13]),
      .m_pad              (mutant_out[14]),
      .m_row_odd          (mutant_out[15]),
      .m_data             (mutant_out[79:16]),
      .m_walk             (mutant_out[80]),
      .m_walk_first       (mutant_out[81]),
      .m_walk_eol         (mutant_out[82])
  );

  reg first = 1'b1;
  always @(posedge aclk) first <= 1'b0;

  // Start both copies in one arbitrary state with the reset asserted. The
  // registers are tied by name because each copy gets its own initial values.
  always @(*) begin
    if (first) begin
      assume (!aresetn);
      assume (u_gold.state_reg == u_mutant.state_reg);
      assume (u_gold.pad_frame_reg == u_mutant.pad_frame_reg);
      assume (u_gold.excess_final_reg == u_mutant.excess_final_reg);
      assume (u_gold.after_frame_reg == u_mutant.after_frame_reg);
      assume (u_gold.extra_seen_reg == u_mutant.extra_seen_reg);
      assume (u_gold.nosof_seen_reg == u_mutant.nosof_seen_reg);
      assume (u_gold.nosof_lines_reg == u_mutant.nosof_lines_reg);
      assume (u_gold.armed_reg == u_mutant.armed_reg);
      assume (u_gold.in_flight_reg == u_mutant.in_flight_reg);
      assume (u_gold.beat_reg == u_mutant.beat_reg);
      assume (u_gold.row_reg == u_mutant.row_reg);
      assume (u_gold.drop_rows_reg == u_mutant.drop_rows_reg);
      assume (u_gold.beat_last_reg == u_mutant.beat_last_reg);
      assume (u_gold.row_last_reg == u_mutant.row_last_reg);
      assume (u_gold.settle_reg == u_mutant.settle_reg);
      assume (u_gold.skip_reg == u_mutant.skip_reg);
      assume (u_gold.tail_left_reg == u_mutant.tail_left_reg);
      assume (u_gold.tail_end_reg == u_mutant.tail_end_reg);
      assume (u_gold.skip_any_reg == u_mutant.skip_any_reg);
      assume (u_gold.skip_last_reg == u_mutant.skip_last_reg);
      assume (u_gold.tail_beats_reg == u_mutant.tail_beats_reg);
      assume (u_gold.fe_frame_start == u_mutant.fe_frame_start);
      assume (u_gold.fe_err == u_mutant.fe_err);
      assume (u_gold.fe_idle == u_mutant.fe_idle);
      assume (u_gold.m_valid == u_mutant.m_valid);
      assume (u_gold.m_first == u_mutant.m_first);
      assume (u_gold.m_eol == u_mutant.m_eol);
      assume (u_gold.m_last == u_mutant.m_last);
      assume (u_gold.m_pad == u_mutant.m_pad);
      assume (u_gold.m_row_odd == u_mutant.m_row_odd);
      assume (u_gold.m_data == u_mutant.m_data);
      assume (u_gold.m_walk == u_mutant.m_walk);
      assume (u_gold.m_walk_first == u_mutant.m_walk_first);
      assume (u_gold.m_walk_eol == u_mutant.m_walk_eol);
    end
  end

  // Note when a start of frame has loaded the line length
  reg loaded;
  always @(posedge aclk) begin
    if (!aresetn) begin
      loaded <= 1'b0;
    end else if (gold_out[1]) begin
      loaded <= 1'b1;
    end
  end

  // Compare every output in every cycle
  always @(*) begin
    assert (gold_out == mutant_out);
  end

  // Help the induction: every other register agrees, the line length agrees
  // once loaded, and before that the sequencer waits for a start of frame
  always @(*) begin
    if (!first) begin
      assert (u_gold.state_reg == u_mutant.state_reg);
      assert (u_gold.pad_frame_reg == u_mutant.pad_frame_reg);
      assert (u_gold.excess_final_reg == u_mutant.excess_final_reg);
      assert (u_gold.after_frame_reg == u_mutant.after_frame_reg);
      assert (u_gold.extra_seen_reg == u_mutant.extra_seen_reg);
      assert (u_gold.nosof_seen_reg == u_mutant.nosof_seen_reg);
      assert (u_gold.nosof_lines_reg == u_mutant.nosof_lines_reg);
      assert (u_gold.armed_reg == u_mutant.armed_reg);
      assert (u_gold.in_flight_reg == u_mutant.in_flight_reg);
      assert (u_gold.beat_reg == u_mutant.beat_reg);
      assert (u_gold.row_reg == u_mutant.row_reg);
      assert (u_gold.drop_rows_reg == u_mutant.drop_rows_reg);
      assert (u_gold.row_last_reg == u_mutant.row_last_reg);
      assert (u_gold.settle_reg == u_mutant.settle_reg);
      assert (u_gold.skip_reg == u_mutant.skip_reg);
      assert (u_gold.tail_left_reg == u_mutant.tail_left_reg);
      assert (u_gold.tail_end_reg == u_mutant.tail_end_reg);
      assert (u_gold.skip_any_reg == u_mutant.skip_any_reg);
      assert (u_gold.skip_last_reg == u_mutant.skip_last_reg);
      assert (u_gold.tail_beats_reg == u_mutant.tail_beats_reg);
      assert (u_gold.m_data == u_mutant.m_data);
      assert (u_gold.m_walk_first == u_mutant.m_walk_first);
      assert (u_gold.m_walk_eol == u_mutant.m_walk_eol);
      assert (!loaded || u_gold.beat_last_reg == u_mutant.beat_last_reg);
      assert (loaded || u_gold.state_reg == 2'd0);
    end
  end

  // Show that the copies do part and that a line and a frame end
  always @(*) begin
    if (!first) begin
      cover (u_gold.beat_last_reg != u_mutant.beat_last_reg);
      cover (gold_out[10] && gold_out[12] && !gold_out[13]);
      cover (gold_out[10] && gold_out[13]);
    end
  end

endmodule
