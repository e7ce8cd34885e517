// Video geometry checker assertions

module dpl_geom_check_checker #(
    parameter X_W       = 13,
    parameter Y_W       = 14,
    parameter ERR_W     = 6,
    parameter SOF_SPLIT = 0
) (
    input logic             aclk,
    input logic             aresetn,
    input logic             s_valid,
    input logic             s_ready,
    input logic             s_sof,
    input logic             s_eol,
    input logic             cfg_enable,
    input logic [  X_W-1:0] nxt_width,
    input logic [  Y_W-1:0] nxt_height,
    input logic             frame_written,
    input logic             sof_take,
    input logic             admit,
    input logic [ERR_W-1:0] fe_err,
    input logic             m_valid,
    input logic             m_pad
);

  localparam BEAT_W = X_W - 2;
  localparam ROW_W = Y_W;
  localparam SPLIT = SOF_SPLIT != 0;
  localparam SHORT_LINE = 0;
  localparam LONG_LINE = 1;
  localparam MISSING_EOL = 2;
  localparam EARLY_SOF = 3;
  localparam EXTRA_LINES = 4;
  localparam NO_SOF = 5;

  // Follow the frame from its start of frame to its write
  logic              flight;
  logic [BEAT_W-1:0] frame_beats;
  logic [ ROW_W-1:0] frame_rows;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      flight      <= 1'b0;
      frame_beats <= '0;
      frame_rows  <= '0;
    end else begin
      if (sof_take) begin
        flight      <= 1'b1;
        frame_beats <= nxt_width[X_W-1:2];
        frame_rows  <= nxt_height;
      end else if (frame_written) begin
        flight <= 1'b0;
      end
    end
  end

  // Note a handled start of frame until its beat is admitted
  logic opening;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      opening <= 1'b0;
    end else if (sof_take) begin
      opening <= 1'b1;
    end else if (admit) begin
      opening <= 1'b0;
    end
  end

  // Follow the geometry table from the head of the input and the beats
  // admitted
  logic [BEAT_W-1:0] admit_col;
  logic [ ROW_W-1:0] admit_row;
  logic              frame_open;
  logic              line_pad;
  logic              excess;
  logic              after_frame;
  logic              extra_seen;
  logic              nosof_seen;
  logic [ ROW_W-1:0] nosof_lines;
  logic              sof_waited;

  // Without SOF_SPLIT the start-of-frame beat is admitted in the cycle it is
  // handled, so it takes the first position of the new frame's geometry. With
  // it, the beat waits at the head for a later admit.
  wire               sof_admit = !SPLIT && sof_take;
  wire               sof_hold = SPLIT && sof_take;
  wire  [BEAT_W-1:0] col_now = sof_admit ? '0 : admit_col;
  wire  [ ROW_W-1:0] row_now = sof_admit ? '0 : admit_row;
  wire  [BEAT_W-1:0] beats_now = sof_admit ? nxt_width[X_W-1:2] : frame_beats;
  wire  [ ROW_W-1:0] rows_now = sof_admit ? nxt_height : frame_rows;

  wire               eol_taken = s_valid && s_ready && s_eol;
  wire               real_admit = admit && s_valid && s_ready && (cfg_enable || opening);
  wire               line_end = col_now == beats_now - 1'b1;
  wire               frame_end = line_end && row_now == rows_now - 1'b1;
  wire               drop = cfg_enable && after_frame && s_valid && s_ready && !s_sof;

  // Count the beats admitted to the frame, real or padded
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      admit_col  <= '0;
      admit_row  <= '0;
      frame_open <= 1'b0;
    end else begin
      if (sof_take) begin
        admit_col  <= '0;
        admit_row  <= '0;
        frame_open <= 1'b1;
      end
      if (admit && !sof_hold) begin
        admit_col <= line_end ? '0 : col_now + 1'b1;
        admit_row <= line_end ? row_now + 1'b1 : row_now;
        if (frame_end) frame_open <= 1'b0;
      end
      if (!cfg_enable) frame_open <= 1'b0;
    end
  end

  // Note a short line's pad and a line's excess past its W/4-th beat
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      line_pad <= 1'b0;
      excess   <= 1'b0;
    end else begin
      if (real_admit && s_eol && !line_end) line_pad <= 1'b1;
      else if (admit && line_end) line_pad <= 1'b0;
      if (real_admit && !s_eol && line_end) excess <= 1'b1;
      else if (eol_taken || (s_valid && s_sof)) excess <= 1'b0;
      if (!cfg_enable || sof_take) begin
        line_pad <= 1'b0;
        excess   <= 1'b0;
      end
    end
  end

  // Beats dropped after a frame that ended with its H-th line
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      after_frame <= 1'b0;
      extra_seen  <= 1'b0;
      nosof_seen  <= 1'b0;
      nosof_lines <= '0;
    end else begin
      if (cfg_enable && ((real_admit && s_eol && frame_end) || (admit && line_pad && frame_end) ||
                         (excess && !frame_open && eol_taken)))
        after_frame <= 1'b1;
      if (drop) extra_seen <= 1'b1;
      if (drop && s_eol && !nosof_seen) begin
        nosof_lines <= nosof_lines + 1'b1;
        if (nosof_lines == frame_rows - 1'b1) nosof_seen <= 1'b1;
      end
      if (!cfg_enable) after_frame <= 1'b0;
      if (sof_take) begin
        after_frame <= 1'b0;
        extra_seen  <= 1'b0;
        nosof_seen  <= 1'b0;
        nosof_lines <= '0;
      end
    end
  end

  // Take a start of frame as first seen in its first cycle at the head of
  // the input, or in the first cycle after a short line's pad, during which
  // the front end reads no input
  always_ff @(posedge aclk) begin
    if (!aresetn) sof_waited <= 1'b0;
    else sof_waited <= s_valid && s_sof && !s_ready && !line_pad;
  end

  wire sof_first = cfg_enable && s_valid && s_sof && !sof_waited;

  // Input that records each geometry code, as the table gives it
  wire short_line = cfg_enable && real_admit && s_eol && !line_end;
  wire long_line = cfg_enable && excess && eol_taken;
  wire missing_eol = sof_first && excess;
  wire early_sof = sof_first && flight && frame_open && !line_pad;
  wire extra_lines = drop && !extra_seen;
  wire no_sof = drop && s_eol && !nosof_seen && nosof_lines == frame_rows - 1'b1;
  wire [1:0] sof_codes = fe_err[EARLY_SOF:MISSING_EOL];

  // Skip the first cycle after reset, whose past values come from the state
  // before the reset took effect
  logic in_reset_reg;

  always_ff @(posedge aclk) in_reset_reg <= !aresetn;

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn || in_reset_reg);

  // Report each geometry code in the cycle after the front end sees the beat
  // that records it
  a_err_short_line :
  assert property (fe_err[SHORT_LINE] |-> $past(short_line))
  else $error("%m: short line not reported after its end of line");

  a_err_long_line :
  assert property (fe_err[LONG_LINE] |-> $past(long_line))
  else $error("%m: long line not reported after the end of its excess");

  a_err_missing_eol :
  assert property (fe_err[MISSING_EOL] |-> $past(missing_eol))
  else $error("%m: missing end of line not reported after the start of frame that ends the excess");

  a_err_early_sof :
  assert property (fe_err[EARLY_SOF] |-> $past(early_sof))
  else $error("%m: early start of frame not reported after its first cycle inside the frame");

  // Code 3 needs the excess of a line and code 4 an open frame, so the
  // excess of a last line records code 3 alone
  a_err_sof_codes :
  assert property (sof_codes != '0 |-> sof_codes == $past({frame_open, excess}))
  else $error("%m: codes 3 and 4 not as the excess and the open frame give them");

  a_err_extra_lines :
  assert property (fe_err[EXTRA_LINES] |-> $past(extra_lines))
  else $error("%m: extra lines not reported after the first beat dropped after a frame");

  a_err_no_sof :
  assert property (fe_err[NO_SOF] |-> $past(no_sof))
  else $error("%m: missing start of frame not reported after the H-th dropped line");

  // Error codes are single-cycle pulses, recorded only while enabled
  a_err_enabled :
  assert property (fe_err != '0 |-> $past(cfg_enable))
  else $error("%m: error recorded while disabled");

  for (genvar bit_index = 0; bit_index < ERR_W; bit_index++) begin : g_err
    a_err_pulse :
    assert property (fe_err[bit_index] |=> !fe_err[bit_index])
    else $error("%m: error code %0d held", bit_index + 1);

    cover_err :
    cover property (fe_err[bit_index]);
  end

  // Padding after an early start of frame, and a missing end of line after
  // the frame was written
  cover_early_sof_pad :
  cover property (fe_err[EARLY_SOF] ##1 m_valid && m_pad);

  cover_missing_eol_written :
  cover property (sof_first && excess && !flight);

endmodule

bind dpl_geom_check dpl_geom_check_checker #(
    .X_W      (X_W),
    .Y_W      (Y_W),
    .ERR_W    (ERR_W),
    .SOF_SPLIT(SOF_SPLIT)
) u_geom_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .s_sof        (s_sof),
    .s_eol        (s_eol),
    .cfg_enable   (cfg_enable),
    .nxt_width    (nxt_width),
    .nxt_height   (nxt_height),
    .frame_written(frame_written),
    .sof_take     (sof_take),
    .admit        (admit),
    .fe_err       (fe_err),
    .m_valid      (m_valid),
    .m_pad        (m_pad)
);
