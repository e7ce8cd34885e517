// Output unit miter for the behind_reg[1] reset mutant

`include "dpl_hdr_defs.vh"

module hdr_mutant_30 (
    input wire                      aclk,
    input wire                      aresetn,
    input wire                      act_out_enable,
    input wire                      wr_space_ok,
    input wire                      s_valid,
    input wire                      s_sof,
    input wire                      s_eol,
    input wire                      s_eof,
    input wire [`DPL_HDR_OUT_W-1:0] s_pixels,
    input wire                      m_axis_video_tready
);

  localparam IN_FLIGHT = `DPL_HDR_FE_LATENCY + `DPL_HDR_NORM_LATENCY + `DPL_HDR_MOTION_LATENCY
      + `DPL_HDR_UPDATE_LATENCY + 4;
  localparam OUT_W = `DPL_HDR_OUT_W + 6;
  localparam TVALID = 0;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  dpl_hdr_out #(
      .IN_FLIGHT(IN_FLIGHT)
  ) u_gold (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .act_out_enable     (act_out_enable),
      .wr_space_ok        (wr_space_ok),
      .s_valid            (s_valid),
      .s_sof              (s_sof),
      .s_eol              (s_eol),
      .s_eof              (s_eof),
      .s_pixels           (s_pixels),
      .m_axis_video_tvalid(gold_out[0]),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (gold_out[OUT_W-1:6]),
      .m_axis_video_tuser (gold_out[1]),
      .m_axis_video_tlast (gold_out[2]),
      .space_ok           (gold_out[3]),
      .out_frame_written  (gold_out[4]),
      .out_frame_taken    (gold_out[5])
  );

  dpl_hdr_out_mutant #(
      .IN_FLIGHT(IN_FLIGHT)
  ) u_mutant (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .act_out_enable     (act_out_enable),
      .wr_space_ok        (wr_space_ok),
      .s_valid            (s_valid),
      .s_sof              (s_sof),
      .s_eol              (s_eol),
      .s_eof              (s_eof),
      .s_pixels           (s_pixels),
      .m_axis_video_tvalid(mutant_out[0]),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (mutant_out[OUT_W-1:6]),
      .m_axis_video_tuser (mutant_out[1]),
      .m_axis_video_tlast (mutant_out[2]),
      .space_ok           (mutant_out[3]),
      .out_frame_written  (mutant_out[4]),
      .out_frame_taken    (mutant_out[5])
  );

  reg first = 1'b1;
  always @(posedge aclk) first <= 1'b0;

  // Count frame ends pushed and taken since reset, saturating at two
  reg  [1:0] pushed_reg;
  reg  [1:0] taken_reg;
  wire       two_pushed = pushed_reg[1];

  always @(posedge aclk) begin
    if (!aresetn) begin
      pushed_reg <= 2'd0;
      taken_reg  <= 2'd0;
    end else begin
      if (u_gold.push_eof && !two_pushed) pushed_reg <= pushed_reg + 2'd1;
      if (u_gold.take_eof && taken_reg != 2'd2) taken_reg <= taken_reg + 2'd1;
    end
  end

  // The FIFOs are cut to free values. Both copies push and pop alike while
  // their outputs agree, so their FIFOs are tied to each other instead, and a
  // frame end leaves only after it was pushed.
  always @(*) begin
    assume (u_gold.fifo_empty == u_mutant.fifo_empty);
    assume (u_gold.fifo_count == u_mutant.fifo_count);
    assume (u_gold.head == u_mutant.head);
    assume (!u_gold.take_eof || two_pushed || taken_reg < pushed_reg);
  end

  // Start both copies in one arbitrary state with the reset asserted
  always @(*) begin
    if (first) begin
      assume (!aresetn);
      assume (u_gold.room_reg == u_mutant.room_reg);
      assume (u_gold.tails_reg == u_mutant.tails_reg);
      assume (u_gold.oldest_reg == u_mutant.oldest_reg);
      assume (u_gold.behind_reg[0] == u_mutant.behind_reg[0]);
      assume (u_gold.behind_reg[1] == u_mutant.behind_reg[1]);
      assume (u_gold.lead_reg == u_mutant.lead_reg);
    end
  end

  // Compare every output in every cycle
  always @(*) begin
    assert (gold_out == mutant_out);
  end

  // Help the induction: every register but the second slot agrees, and that
  // slot differs only until the second frame end since reset opens it
  always @(*) begin
    if (!first) begin
      assert (u_gold.room_reg == u_mutant.room_reg);
      assert (u_gold.tails_reg == u_mutant.tails_reg);
      assert (u_gold.oldest_reg == u_mutant.oldest_reg);
      assert (u_gold.behind_reg[0] == u_mutant.behind_reg[0]);
      assert (u_gold.lead_reg == u_mutant.lead_reg);
      assert (pushed_reg != 2'd3 && taken_reg != 2'd3);
      if (!two_pushed) begin
        assert (taken_reg <= pushed_reg);
        assert (u_gold.tails_reg == pushed_reg - taken_reg);
        assert (u_gold.oldest_reg == taken_reg[0]);
      end
      if (u_gold.behind_reg[1] != u_mutant.behind_reg[1]) begin
        assert (!two_pushed);
      end
      cover (u_gold.behind_reg[1] != u_mutant.behind_reg[1] && aresetn && act_out_enable && s_valid && s_eof);
      cover (two_pushed && u_gold.oldest_reg && u_gold.take_eof);
    end
  end

endmodule
