// Geometry checker miter for the row_last_reg reset mutant

`include "dpl_hdr_defs.vh"

module hdr_mutant_8 (
    input wire                    aclk,
    input wire                    aresetn,
    input wire                    s_valid,
    input wire [            63:0] s_data,
    input wire                    s_sof,
    input wire                    s_eol,
    input wire                    cfg_enable,
    input wire [`DPL_HDR_X_W-1:0] nxt_width,
    input wire [`DPL_HDR_Y_W-1:0] nxt_height,
    input wire                    space_ok,
    input wire                    frame_written
);

  localparam OUT_W = 83;
  localparam M_VALID = 12;
  localparam M_EOF = 15;
  localparam [2:0] ST_WAIT = 3'd0;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  dpl_geom_check #(
      .X_W      (`DPL_HDR_X_W),
      .Y_W      (`DPL_HDR_Y_W),
      .ERR_W    (`DPL_HDR_ERR_W),
      .DATA_W   (64),
      .SOF_SPLIT(1)
  ) u_gold (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .s_valid      (s_valid),
      .s_ready      (gold_out[0]),
      .s_data       (s_data),
      .s_sof        (s_sof),
      .s_eol        (s_eol),
      .cfg_enable   (cfg_enable),
      .nxt_width    (nxt_width),
      .nxt_height   (nxt_height),
      .space_ok     (space_ok),
      .frame_written(frame_written),
      .sof_take     (gold_out[1]),
      .sof_tag      (gold_out[3:2]),
      .admit        (gold_out[4]),
      .fe_err       (gold_out[10:5]),
      .fe_idle      (gold_out[11]),
      .m_valid      (gold_out[12]),
      .m_sof        (gold_out[13]),
      .m_eol        (gold_out[14]),
      .m_eof        (gold_out[15]),
      .m_pad        (gold_out[16]),
      .m_row        (gold_out[18:17]),
      .m_data       (gold_out[82:19])
  );

  dpl_geom_check_mutant #(
      .X_W      (`DPL_HDR_X_W),
      .Y_W      (`DPL_HDR_Y_W),
      .ERR_W    (`DPL_HDR_ERR_W),
      .DATA_W   (64),
      .SOF_SPLIT(1)
  ) u_mutant (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .s_valid      (s_valid),
      .s_ready      (mutant_out[0]),
      .s_data       (s_data),
      .s_sof        (s_sof),
      .s_eol        (s_eol),
      .cfg_enable   (cfg_enable),
      .nxt_width    (nxt_width),
      .nxt_height   (nxt_height),
      .space_ok     (space_ok),
      .frame_written(frame_written),
      .sof_take     (mutant_out[1]),
      .sof_tag      (mutant_out[3:2]),
      .admit        (mutant_out[4]),
      .fe_err       (mutant_out[10:5]),
      .fe_idle      (mutant_out[11]),
      .m_valid      (mutant_out[12]),
      .m_sof        (mutant_out[13]),
      .m_eol        (mutant_out[14]),
      .m_eof        (mutant_out[15]),
      .m_pad        (mutant_out[16]),
      .m_row        (mutant_out[18:17]),
      .m_data       (mutant_out[82:19])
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
      assume (u_gold.in_flight_reg == u_mutant.in_flight_reg);
      assume (u_gold.beat_reg == u_mutant.beat_reg);
      assume (u_gold.row_reg == u_mutant.row_reg);
      assume (u_gold.beat_last_reg == u_mutant.beat_last_reg);
      assume (u_gold.row_last_reg == u_mutant.row_last_reg);
      assume (u_gold.fe_err == u_mutant.fe_err);
      assume (u_gold.fe_idle == u_mutant.fe_idle);
      assume (u_gold.m_valid == u_mutant.m_valid);
      assume (u_gold.m_sof == u_mutant.m_sof);
      assume (u_gold.m_eol == u_mutant.m_eol);
      assume (u_gold.m_eof == u_mutant.m_eof);
      assume (u_gold.m_pad == u_mutant.m_pad);
      assume (u_gold.m_row == u_mutant.m_row);
      assume (u_gold.m_data == u_mutant.m_data);
      assume (u_gold.g_tag.sof_tag_reg == u_mutant.g_tag.sof_tag_reg);
    end
  end

  // Compare every output in every cycle
  always @(*) begin
    assert (gold_out == mutant_out);
  end

  // Help the induction: every register but the last row agrees
  always @(*) begin
    if (!first) begin
      assert (u_gold.state_reg == u_mutant.state_reg);
      assert (u_gold.pad_frame_reg == u_mutant.pad_frame_reg);
      assert (u_gold.excess_final_reg == u_mutant.excess_final_reg);
      assert (u_gold.after_frame_reg == u_mutant.after_frame_reg);
      assert (u_gold.extra_seen_reg == u_mutant.extra_seen_reg);
      assert (u_gold.nosof_seen_reg == u_mutant.nosof_seen_reg);
      assert (u_gold.nosof_lines_reg == u_mutant.nosof_lines_reg);
      assert (u_gold.in_flight_reg == u_mutant.in_flight_reg);
      assert (u_gold.beat_reg == u_mutant.beat_reg);
      assert (u_gold.row_reg == u_mutant.row_reg);
      assert (u_gold.beat_last_reg == u_mutant.beat_last_reg);
    end
  end

  // The last row differs only while no frame has opened since reset, and the
  // first start of frame loads it in both copies
  always @(*) begin
    if (!first) begin
      assert (u_gold.row_last_reg == u_mutant.row_last_reg ||
              (u_gold.state_reg == ST_WAIT && !u_gold.after_frame_reg));
      cover (u_gold.row_last_reg != u_mutant.row_last_reg && aresetn && cfg_enable && s_valid && s_sof);
      cover (gold_out[M_VALID] && gold_out[M_EOF]);
    end
  end

endmodule
