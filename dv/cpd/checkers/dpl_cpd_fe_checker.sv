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
    input logic [                               1:0] act_bits,
    input logic [                `DPL_CPD_MAP_W-1:0] act_map,
    input logic [             `DPL_CPD_BLACKS_W-1:0] act_black,
    input logic                                      space_ok,
    input logic                                      frame_written,
    input logic                                      fe_sof_take,
    // Frame in flight and its geometry, as u_geom_checker follows them
    input logic                                      flight,
    input logic [                  `DPL_CPD_X_W-3:0] frame_beats,
    input logic [                  `DPL_CPD_Y_W-1:0] frame_rows,
    input logic                                      fe_idle,
    input logic                                      in_valid,
    input logic                                      in_ready,
    input logic                                      in_sof,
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
    .act_bits           (act_bits),
    .act_map            (act_map),
    .act_black          (act_black),
    .space_ok           (space_ok),
    .frame_written      (frame_written),
    .fe_sof_take        (fe_sof_take),
    .flight             (u_geom.u_geom_checker.flight),
    .frame_beats        (u_geom.u_geom_checker.frame_beats),
    .frame_rows         (u_geom.u_geom_checker.frame_rows),
    .fe_idle            (fe_idle),
    .in_valid           (in_valid),
    .in_ready           (in_ready),
    .in_sof             (in_sof),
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
