// Color-polarization front-end checker

`include "dpl_cpd_defs.vh"
`include "dpl_cpd_regs.vh"

module dpl_cpd_fe_checker (
    input logic                                      aclk,
    input logic                                      aresetn,
    input logic                                      s_axis_video_tvalid,
    input logic                                      s_axis_video_tready,
    input logic [                              63:0] s_axis_video_tdata,
    input logic [                               0:0] s_axis_video_tuser,
    input logic                                      s_axis_video_tlast,
    input logic                                      cfg_enable,
    input logic [                  `DPL_CPD_X_W-1:0] nxt_width,
    input logic [                  `DPL_CPD_Y_W-1:0] nxt_height,
    input logic [                               1:0] act_bits,
    input logic [                `DPL_CPD_MAP_W-1:0] act_map,
    input logic [             `DPL_CPD_BLACKS_W-1:0] act_black,
    input logic                                      space_ok,
    input logic                                      frame_written,
    input logic                                      fe_sof_take,
    input logic [                `DPL_CPD_ERR_W-1:0] fe_err,
    input logic                                      fe_idle,
    input logic                                      in_valid,
    input logic                                      in_ready,
    input logic                                      in_sof,
    input logic                                      in_eol,
    input logic                                      admit,
    input logic                                      geom_valid,
    input logic                                      geom_pad,
    input logic [                               1:0] geom_row,
    input logic [                              63:0] geom_data,
    input logic                                      m_valid,
    input logic                                      m_sof,
    input logic                                      m_eol,
    input logic                                      m_eof,
    input logic [`DPL_CPD_LANES*`DPL_CPD_CELL_W-1:0] m_pixels
);

  localparam LANES = `DPL_CPD_LANES;
  localparam CELL_W = `DPL_CPD_CELL_W;
  localparam RAW_W = `DPL_CPD_RAW_W;
  localparam BLACK_W = `DPL_CPD_BLACK_W;
  localparam BEAT_W = `DPL_CPD_X_W - 2;
  localparam ROW_W = `DPL_CPD_Y_W;
  localparam ERR_W = `DPL_CPD_ERR_W;
  localparam SHORT_LINE = 0;
  localparam LONG_LINE = 1;
  localparam MISSING_EOL = 2;
  localparam EARLY_SOF = 3;
  localparam EXTRA_LINES = 4;
  localparam NO_SOF = 5;

  // Follow the frame from its start of frame to its write into the output FIFO
  logic              flight;
  logic [BEAT_W-1:0] frame_beats;
  logic [ ROW_W-1:0] frame_rows;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      flight      <= 1'b0;
      frame_beats <= '0;
      frame_rows  <= '0;
    end else begin
      if (fe_sof_take) begin
        flight      <= 1'b1;
        frame_beats <= nxt_width[`DPL_CPD_X_W-1:2];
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
    end else if (fe_sof_take) begin
      opening <= 1'b1;
    end else if (admit) begin
      opening <= 1'b0;
    end
  end

  // Follow the output position
  logic [BEAT_W-1:0] out_col;
  logic [ ROW_W-1:0] out_row;
  logic              out_open;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      out_col  <= '0;
      out_row  <= '0;
      out_open <= 1'b0;
    end else if (m_valid) begin
      if (m_eol) begin
        out_col <= '0;
        out_row <= m_eof ? '0 : out_row + 1'b1;
      end else begin
        out_col <= out_col + 1'b1;
      end
      out_open <= !m_eof;
    end
  end

  // Condition a beat as the specification states it, lane by lane
  function automatic logic [LANES*CELL_W-1:0] conditioned(
      input logic [63:0] data, input logic [1:0] row, input logic [1:0] bits,
      input logic [`DPL_CPD_MAP_W-1:0] map, input logic [`DPL_CPD_BLACKS_W-1:0] black);
    logic [LANES*CELL_W-1:0] cells;
    int full;
    int shift;
    case (bits)
      2'd0: begin
        full  = 255;
        shift = 4;
      end
      2'd1: begin
        full  = 1023;
        shift = 2;
      end
      default: begin
        full  = 4095;
        shift = 0;
      end
    endcase
    for (int lane = 0; lane < LANES; lane++) begin
      int   code;
      int   level;
      int   value;
      logic saturated;
      logic clamped;
      code      = int'(map[4*(4*int'(row)+lane)+:4]);
      value     = int'(data[RAW_W*lane+:RAW_W]);
      saturated = value >= full;
      if (saturated) value = full;
      level   = value - int'(black[BLACK_W*(code/4)+:BLACK_W]);
      clamped = level < 0;
      if (clamped) level = 0;
      level = level << shift;
      cells[CELL_W*lane+:CELL_W] = {clamped, saturated, 12'(level)};
    end
    return cells;
  endfunction

  logic [LANES*CELL_W-1:0] expected_cells;
  logic                    expected_pad;

  always_ff @(posedge aclk) begin
    if (geom_valid) begin
      expected_cells <= conditioned(geom_data, geom_row, act_bits, act_map, act_black);
      expected_pad   <= geom_pad;
    end
  end

  // Reset and input handshake
  a_ready_in_reset :
  assert property (@(posedge aclk) !aresetn |-> !s_axis_video_tready)
  else $error("%m: input ready in reset");

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn); a_input_stable :
  assert property (s_axis_video_tvalid && !s_axis_video_tready |=> s_axis_video_tvalid && $stable(
      s_axis_video_tdata
  ) && $stable(
      s_axis_video_tuser
  ) && $stable(
      s_axis_video_tlast
  ))
  else $error("%m: input beat changed while refused");

  // A start of frame is handled from the input register, enabled, past the
  // barrier and with space
  a_sof_take :
  assert property (fe_sof_take |-> in_valid && in_ready && in_sof && cfg_enable && space_ok)
  else $error("%m: start of frame handled without its beat, enable or space");

  a_sof_barrier :
  assert property (fe_sof_take |-> !flight)
  else $error("%m: start of frame handled while a frame is in flight");

  a_written_in_flight :
  assert property (frame_written |-> flight && !out_open && !m_valid)
  else $error("%m: frame written before its last beat left the front end");

  a_idle :
  assert property (fe_idle |-> !flight && !out_open)
  else $error("%m: idle with a frame in flight");

  // Every beat enters the pipeline with space downstream
  a_admit_with_space :
  assert property (geom_valid |-> $past(space_ok))
  else $error("%m: beat admitted without space");

  a_output_in_flight :
  assert property (m_valid |-> flight)
  else $error("%m: beat outside a frame");

  // Exactly W/4 beats a line and H lines a frame
  a_sof_first :
  assert property (m_valid |-> m_sof == (out_col == '0 && out_row == '0))
  else $error("%m: start of frame misplaced");

  a_eol_last_beat :
  assert property (m_valid |-> m_eol == (out_col == frame_beats - 1'b1))
  else $error("%m: end of line misplaced");

  a_eof_last_row :
  assert property (m_valid |-> m_eof == (m_eol && out_row == frame_rows - 1'b1))
  else $error("%m: end of frame misplaced");

  // Pixels are conditioned, and pad pixels are zero with no flag
  a_pad_zero :
  assert property (m_valid && expected_pad |-> m_pixels == '0)
  else $error("%m: pad pixel not zero");

  a_conditioned :
  assert property (m_valid && !expected_pad |-> m_pixels == expected_cells)
  else $error("%m: pixel conditioned wrongly");

  // Follow the geometry table from the head of the slice and the beats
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

  // The start-of-frame beat is admitted in the cycle it is handled, so it
  // takes the first position of the new frame's geometry
  wire  [BEAT_W-1:0] col_now = fe_sof_take ? '0 : admit_col;
  wire  [ ROW_W-1:0] row_now = fe_sof_take ? '0 : admit_row;
  wire  [BEAT_W-1:0] beats_now = fe_sof_take ? nxt_width[`DPL_CPD_X_W-1:2] : frame_beats;
  wire  [ ROW_W-1:0] rows_now = fe_sof_take ? nxt_height : frame_rows;

  wire               eol_taken = in_valid && in_ready && in_eol;
  wire               real_admit = admit && in_valid && in_ready && (cfg_enable || opening);
  wire               line_end = col_now == beats_now - 1'b1;
  wire               frame_end = line_end && row_now == rows_now - 1'b1;
  wire               drop = cfg_enable && after_frame && in_valid && in_ready && !in_sof;

  // Count the beats admitted to the frame, real or padded
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      admit_col  <= '0;
      admit_row  <= '0;
      frame_open <= 1'b0;
    end else begin
      if (fe_sof_take) begin
        admit_col  <= '0;
        admit_row  <= '0;
        frame_open <= 1'b1;
      end
      if (admit) begin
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
      if (real_admit && in_eol && !line_end) line_pad <= 1'b1;
      else if (admit && line_end) line_pad <= 1'b0;
      if (real_admit && !in_eol && line_end) excess <= 1'b1;
      else if (eol_taken || (in_valid && in_sof)) excess <= 1'b0;
      if (!cfg_enable || fe_sof_take) begin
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
      if (cfg_enable && ((real_admit && in_eol && frame_end) || (admit && line_pad && frame_end) ||
                         (excess && !frame_open && eol_taken)))
        after_frame <= 1'b1;
      if (drop) extra_seen <= 1'b1;
      if (drop && in_eol && !nosof_seen) begin
        nosof_lines <= nosof_lines + 1'b1;
        if (nosof_lines == frame_rows - 1'b1) nosof_seen <= 1'b1;
      end
      if (!cfg_enable) after_frame <= 1'b0;
      if (fe_sof_take) begin
        after_frame <= 1'b0;
        extra_seen  <= 1'b0;
        nosof_seen  <= 1'b0;
        nosof_lines <= '0;
      end
    end
  end

  // Take a start of frame as first seen in its first cycle at the head of
  // the slice, or in the first cycle after a short line's pad, during which
  // the front end reads no input
  always_ff @(posedge aclk) begin
    if (!aresetn) sof_waited <= 1'b0;
    else sof_waited <= in_valid && in_sof && !in_ready && !line_pad;
  end

  wire sof_first = cfg_enable && in_valid && in_sof && !sof_waited;

  // Input that records each geometry code, as the table gives it
  wire short_line = cfg_enable && real_admit && in_eol && !line_end;
  wire long_line = cfg_enable && excess && eol_taken;
  wire missing_eol = sof_first && excess;
  wire early_sof = sof_first && flight && frame_open && !line_pad;
  wire extra_lines = drop && !extra_seen;
  wire no_sof = drop && in_eol && !nosof_seen && nosof_lines == frame_rows - 1'b1;
  wire [1:0] sof_codes = fe_err[EARLY_SOF:MISSING_EOL];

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
  end

endmodule

bind dpl_cpd_fe dpl_cpd_fe_checker u_fe_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .s_axis_video_tdata (s_axis_video_tdata),
    .s_axis_video_tuser (s_axis_video_tuser),
    .s_axis_video_tlast (s_axis_video_tlast),
    .cfg_enable         (cfg_enable),
    .nxt_width          (nxt_width),
    .nxt_height         (nxt_height),
    .act_bits           (act_bits),
    .act_map            (act_map),
    .act_black          (act_black),
    .space_ok           (space_ok),
    .frame_written      (frame_written),
    .fe_sof_take        (fe_sof_take),
    .fe_err             (fe_err),
    .fe_idle            (fe_idle),
    .in_valid           (in_valid),
    .in_ready           (in_ready),
    .in_sof             (in_sof),
    .in_eol             (in_eol),
    .admit              (u_geom.admit),
    .geom_valid         (geom_valid),
    .geom_pad           (geom_pad),
    .geom_row           (geom_row),
    .geom_data          (geom_data),
    .m_valid            (m_valid),
    .m_sof              (m_sof),
    .m_eol              (m_eol),
    .m_eof              (m_eof),
    .m_pixels           (m_pixels)
);
