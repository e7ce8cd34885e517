// Geometry checker mutant miter

`include "dpl_cpd_defs.vh"

module cpd_mutant_geom #(
    parameter ROW = 4
) (
    input wire                     aclk,
    input wire                     aresetn,
    input wire                     s_valid,
    input wire [63:0]              s_data,
    input wire                     s_sof,
    input wire                     s_eol,
    input wire                     cfg_enable,
    input wire [`DPL_CPD_X_W-1:0]  nxt_width,
    input wire [`DPL_CPD_Y_W-1:0]  nxt_height,
    input wire                     space_ok,
    input wire                     frame_written
);

  localparam OUT_W = 80;
  localparam M_PAD = 13;
  localparam [1:0] ST_LINE = 2'd1;
  localparam [1:0] ST_PAD = 2'd3;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  dpl_geom_check #(
      .X_W   (`DPL_CPD_X_W),
      .Y_W   (`DPL_CPD_Y_W),
      .ERR_W (`DPL_CPD_ERR_W),
      .DATA_W(64)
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
      .sof_tag      (),
      .admit        (),
      .fe_err       (gold_out[7:2]),
      .fe_idle      (gold_out[8]),
      .m_valid      (gold_out[9]),
      .m_sof        (gold_out[10]),
      .m_eol        (gold_out[11]),
      .m_eof        (gold_out[12]),
      .m_pad        (gold_out[13]),
      .m_row        (gold_out[15:14]),
      .m_data       (gold_out[79:16])
  );

  dpl_geom_check_mutant #(
      .X_W   (`DPL_CPD_X_W),
      .Y_W   (`DPL_CPD_Y_W),
      .ERR_W (`DPL_CPD_ERR_W),
      .DATA_W(64)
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
      .sof_tag      (),
      .admit        (),
      .fe_err       (mutant_out[7:2]),
      .fe_idle      (mutant_out[8]),
      .m_valid      (mutant_out[9]),
      .m_sof        (mutant_out[10]),
      .m_eol        (mutant_out[11]),
      .m_eof        (mutant_out[12]),
      .m_pad        (mutant_out[13]),
      .m_row        (mutant_out[15:14]),
      .m_data       (mutant_out[79:16])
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
    end
  end

  // Compare every output in every cycle
  always @(*) begin
    assert (gold_out == mutant_out);
  end

  // Help the induction: every register but the pad flag agrees
  always @(*) begin
    if (!first) begin
      assert (u_gold.state_reg == u_mutant.state_reg);
      assert (u_gold.excess_final_reg == u_mutant.excess_final_reg);
      assert (u_gold.after_frame_reg == u_mutant.after_frame_reg);
      assert (u_gold.extra_seen_reg == u_mutant.extra_seen_reg);
      assert (u_gold.nosof_seen_reg == u_mutant.nosof_seen_reg);
      assert (u_gold.nosof_lines_reg == u_mutant.nosof_lines_reg);
      assert (u_gold.in_flight_reg == u_mutant.in_flight_reg);
      assert (u_gold.beat_reg == u_mutant.beat_reg);
      assert (u_gold.row_reg == u_mutant.row_reg);
      assert (u_gold.beat_last_reg == u_mutant.beat_last_reg);
      assert (u_gold.row_last_reg == u_mutant.row_last_reg);
    end
  end

  // Track the enable for mutant 5
  reg enable_prev_reg = 1'b0;
  reg fell_prev_reg = 1'b0;
  wire fell = enable_prev_reg && !cfg_enable;
  always @(posedge aclk) begin
    enable_prev_reg <= cfg_enable;
    fell_prev_reg   <= fell;
  end

  generate
    if (ROW == 4) begin : g_reset
      // The pad flag agrees whenever the pad state reads it
      always @(*) begin
        if (!first) begin
          assert (u_gold.state_reg != ST_PAD || u_gold.pad_frame_reg == u_mutant.pad_frame_reg);
          cover (u_gold.pad_frame_reg != u_mutant.pad_frame_reg);
          cover (u_gold.state_reg == ST_PAD && gold_out[M_PAD]);
        end
      end
    end else begin : g_disable
      // The register block never changes the enable in two cycles running,
      // which the enable task proves, so it is assumed here
      always @(*) begin
        assume (!fell_prev_reg || !cfg_enable);
      end

      // A line is open only after a cycle with the enable set, and the pad
      // flags differ only in the first pad cycle after the enable fell
      always @(*) begin
        if (!first) begin
          assert (u_gold.state_reg != ST_LINE || enable_prev_reg);
          assert (u_gold.pad_frame_reg == u_mutant.pad_frame_reg || (u_gold.state_reg == ST_PAD && fell_prev_reg));
          cover (u_gold.pad_frame_reg != u_mutant.pad_frame_reg);
          cover (u_gold.state_reg == ST_PAD && fell_prev_reg && gold_out[M_PAD]);
        end
      end
    end
  endgenerate

endmodule
