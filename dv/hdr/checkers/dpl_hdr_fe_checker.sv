// HDR front-end checker

`include "dpl_hdr_defs.vh"
`include "dpl_hdr_regs.vh"

module dpl_hdr_fe_checker (
    input logic                         aclk,
    input logic                         aresetn,
    input logic                         s_axis_video_tvalid,
    input logic                         s_axis_video_tready,
    input logic [                 63:0] s_axis_video_tdata,
    input logic [                  2:0] s_axis_video_tuser,
    input logic                         s_axis_video_tlast,
    input logic                         cfg_enable,
    input logic [     `DPL_HDR_X_W-1:0] nxt_width,
    input logic [                  2:0] nxt_expo_count,
    input logic                         nxt_expo_counted,
    input logic [                  1:0] nxt_expo_first,
    input logic                         nxt_sync,
    input logic                         nxt_restart,
    input logic [                  1:0] nxt_ring,
    input logic [                  1:0] act_bits,
    input logic [   `DPL_HDR_PIX_W-1:0] act_clip,
    input logic [`DPL_HDR_BLACKS_W-1:0] act_black,
    input logic                         space_ok,
    input logic                         state_ok,
    input logic                         frame_written,
    input logic                         wr_error,
    input logic                         fe_sof_take,
    // Frame in flight, its geometry and a start of frame not yet admitted,
    // as u_geom_checker follows them
    input logic                         flight,
    input logic [     `DPL_HDR_X_W-3:0] frame_beats,
    input logic [     `DPL_HDR_Y_W-1:0] frame_rows,
    input logic                         opening,
    input logic                         fe_tag_err,
    input logic                         fe_idle,
    input logic                         frame_start,
    input logic [                  1:0] frame_expo,
    input logic                         frame_restart,
    input logic                         frame_pass,
    input logic [                  1:0] frame_rd_buf,
    input logic [                  1:0] frame_wr_buf,
    input logic                         state_take,
    input logic                         in_valid,
    input logic                         in_ready,
    input logic                         in_sof,
    input logic [                  1:0] in_tag,
    input logic                         geom_valid,
    input logic                         geom_pad,
    input logic                         geom_row_odd,
    input logic [                 63:0] geom_data,
    input logic                         m_valid,
    input logic                         m_sof,
    input logic                         m_eol,
    input logic                         m_eof,
    input logic                         m_pad,
    input logic [ `DPL_HDR_CELLS_W-1:0] m_cells
);

  localparam LANES = `DPL_HDR_LANES;
  localparam CELL_W = `DPL_HDR_CELL_W;
  localparam RAW_W = `DPL_HDR_RAW_W;
  localparam BLACK_W = `DPL_HDR_BLACK_W;
  localparam BEAT_W = `DPL_HDR_X_W - 2;
  localparam ROW_W = `DPL_HDR_Y_W;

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

  // Restart causes since the last frame handled
  logic restart_pending;
  logic cause_reset;
  logic cause_disable;
  logic cause_write_error;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      restart_pending   <= 1'b1;
      cause_reset       <= 1'b1;
      cause_disable     <= 1'b0;
      cause_write_error <= 1'b0;
    end else begin
      if (fe_sof_take) begin
        restart_pending   <= 1'b0;
        cause_reset       <= 1'b0;
        cause_disable     <= 1'b0;
        cause_write_error <= 1'b0;
      end
      if (!cfg_enable) begin
        restart_pending <= 1'b1;
        cause_disable   <= 1'b1;
      end
      if (wr_error) begin
        restart_pending   <= 1'b1;
        cause_write_error <= 1'b1;
      end
    end
  end

  // Tags of the frame being handled, as the specification states them
  int   count;
  int   counted_index;
  logic tag_bad;
  logic restart_now;
  int   ring;

  always_comb begin
    count = int'(nxt_expo_count);
    if (count == 0) count = 1;
    if (count > 4) count = 4;
    counted_index = nxt_sync ? int'(nxt_expo_first) : (int'(frame_expo) + 1) % 4;
    if (counted_index >= count) counted_index = 0;
    tag_bad     = !nxt_expo_counted && int'(in_tag) >= count;
    restart_now = restart_pending || nxt_restart;
    ring        = (nxt_ring == 2'd3) ? 3 : 2;
  end

  logic       sof_taken;
  logic [1:0] expected_expo;
  logic       expected_pass;
  logic       expected_restart;
  logic [1:0] expected_rd_buf;
  logic [1:0] expected_wr_buf;

  always_ff @(posedge aclk) begin
    sof_taken <= aresetn && fe_sof_take;
    if (fe_sof_take) begin
      expected_expo    <= nxt_expo_counted ? 2'(counted_index) : in_tag;
      expected_pass    <= tag_bad;
      expected_restart <= restart_now;
      expected_rd_buf  <= frame_wr_buf;
      expected_wr_buf  <= restart_now ? 2'd0 : 2'((int'(frame_wr_buf) + 1) % ring);
    end
  end

  // Condition a beat as the specification states it, lane by lane
  function automatic logic [LANES*CELL_W-1:0] conditioned(
      input logic [63:0] data, input logic row_odd, input logic [1:0] bits,
      input logic [`DPL_HDR_PIX_W-1:0] clip, input logic [`DPL_HDR_BLACKS_W-1:0] black);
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
      int code;
      int value;
      logic [3:0] level;
      int phase;
      logic clipped;
      code = int'(data[RAW_W*lane+:RAW_W]);
      if (code > full) code = full;
      clipped = code >= int'(clip);
      level   = 4'((code << shift) >> 8);
      phase   = 2 * int'(row_odd) + lane % 2;
      value   = code - int'(black[BLACK_W*phase+:BLACK_W]);
      if (value < 0) value = 0;
      value = value << shift;
      cells[CELL_W*lane+:CELL_W] = {clipped, level, 12'(value)};
    end
    return cells;
  endfunction

  logic [LANES*CELL_W-1:0] expected_cells;
  logic                    expected_pad;

  always_ff @(posedge aclk) begin
    if (geom_valid) begin
      expected_cells <= conditioned(geom_data, geom_row_odd, act_bits, act_clip, act_black);
      expected_pad   <= geom_pad;
    end
  end

  wire [67:0] input_beat = {s_axis_video_tlast, s_axis_video_tuser, s_axis_video_tdata};
  wire input_refused = s_axis_video_tvalid && !s_axis_video_tready;

  // Skip the first cycle after reset, whose past values come from the state
  // before the reset took effect
  logic in_reset_reg;

  always_ff @(posedge aclk) in_reset_reg <= !aresetn;

  // Reset and input handshake
  a_ready_in_reset :
  assert property (@(posedge aclk) !aresetn |-> !s_axis_video_tready)
  else $error("%m: input ready in reset");

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn || in_reset_reg);

  // Hold a refused input beat
  a_input_stable :
  assert property (input_refused |=> s_axis_video_tvalid && $stable(input_beat))
  else $error("%m: input beat changed while refused");

  // A start of frame is handled at the head of the slice, enabled and past
  // the barrier, and stays there until it is admitted
  a_sof_take :
  assert property (fe_sof_take |-> in_valid && in_sof && !in_ready && cfg_enable)
  else $error("%m: start of frame handled without its beat or enable");

  a_width_whole_beats :
  assert property (nxt_width[1:0] == 2'b00)
  else $error("%m: frame width not a whole number of beats");

  a_sof_barrier :
  assert property (fe_sof_take |-> !flight)
  else $error("%m: start of frame handled while a frame is in flight");

  a_frame_start :
  assert property (frame_start == sof_taken)
  else $error("%m: frame start not one cycle after the handle");

  a_written_in_flight :
  assert property (frame_written |-> flight && !out_open && !m_valid)
  else $error("%m: frame written before its last beat left the front end");

  a_idle :
  assert property (fe_idle |-> !flight && !out_open)
  else $error("%m: idle with a frame in flight");

  // Every beat is admitted with space and a state credit, and the credit is
  // taken in the cycle of the admit
  a_admit_with_credit :
  assert property (state_take |-> space_ok && state_ok)
  else $error("%m: beat admitted without space or credit");

  a_take_is_admit :
  assert property (geom_valid == $past(state_take))
  else $error("%m: state credit taken apart from the admit");

  a_first_admit_sof :
  assert property (opening && state_take |-> in_valid && in_sof && in_ready)
  else $error("%m: first beat of a frame is not its start of frame");

  a_take_in_flight :
  assert property (state_take |-> flight)
  else $error("%m: beat admitted outside a frame");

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

  a_first_beat_real :
  assert property (m_valid && m_sof |-> !m_pad)
  else $error("%m: first beat of a frame padded");

  // Samples are conditioned, and pad cells are zero
  a_pad_flag :
  assert property (m_valid |-> m_pad == expected_pad)
  else $error("%m: pad flag lost");

  a_pad_zero :
  assert property (m_valid && m_pad |-> m_cells == '0)
  else $error("%m: pad cell not zero");

  a_conditioned :
  assert property (m_valid && !m_pad |-> m_cells == expected_cells)
  else $error("%m: sample conditioned wrongly");

  // Frame tags change only with a start of frame
  wire [7:0] tags = {frame_expo, frame_restart, frame_pass, frame_rd_buf, frame_wr_buf};

  a_tags_stable :
  assert property (!$past(fe_sof_take) |-> $stable(tags))
  else $error("%m: frame tags changed inside a frame");

  a_tag_expo :
  assert property (sof_taken |-> frame_expo == expected_expo)
  else $error("%m: exposure index wrong");

  a_tag_pass :
  assert property (sof_taken |-> frame_pass == expected_pass)
  else $error("%m: pass frame wrong");

  a_tag_restart :
  assert property (sof_taken |-> frame_restart == expected_restart)
  else $error("%m: restart tag wrong");

  a_tag_buffers :
  assert property (sof_taken |-> frame_wr_buf == expected_wr_buf &&
      (frame_restart || frame_rd_buf == expected_rd_buf))
  else $error("%m: state buffer wrong");

  // A bad tag is recorded in the cycle in which its start of frame is
  // handled, and reported to the registers in the next, the cycle in which
  // its bit must show
  a_tag_err :
  assert property (fe_tag_err == $past(fe_sof_take && tag_bad))
  else $error("%m: bad tag not reported in the cycle after its start of frame");

  // Exposure tags and restart causes
  for (genvar index = 0; index < `DPL_HDR_EXPOS; index++) begin : g_index
    cover_tagged :
    cover property (fe_sof_take && !nxt_expo_counted && !tag_bad && in_tag == 2'(index));

    cover_counted :
    cover property (fe_sof_take && nxt_expo_counted && counted_index == index);
  end

  cover_counted_wrap :
  cover property (fe_sof_take && nxt_expo_counted && !nxt_sync && frame_expo != 2'd3 &&
                  counted_index == 0);

  cover_counted_sync :
  cover property (fe_sof_take && nxt_expo_counted && nxt_sync);

  cover_bad_tag :
  cover property (fe_sof_take && tag_bad);

  cover_bad_tag_restart :
  cover property (fe_sof_take && tag_bad && restart_now);

  cover_restart_reset :
  cover property (fe_sof_take && cause_reset);

  cover_restart_disable :
  cover property (fe_sof_take && cause_disable && !cause_reset);

  cover_restart_write_error :
  cover property (fe_sof_take && cause_write_error);

  cover_restart_commit :
  cover property (fe_sof_take && nxt_restart && !restart_pending);

  cover_ring_three_wrap :
  cover property (fe_sof_take && !restart_now && ring == 3 && frame_wr_buf == 2'd2);

  // Stalls, pads and early starts of frame
  cover_credit_stall :
  cover property (flight && in_valid && !in_sof && space_ok && !state_ok);

  cover_barrier_wait :
  cover property (in_valid && in_sof && flight && !opening && cfg_enable);

  cover_sof_held :
  cover property (opening && in_valid && in_sof && !state_take);

  cover_disable_pad :
  cover property (geom_valid && geom_pad && !cfg_enable);

  cover_clipped :
  cover property (m_valid && !m_pad && m_cells[`DPL_HDR_CELL_CLIP]);

endmodule

bind dpl_hdr_fe dpl_hdr_fe_checker u_fe_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .s_axis_video_tdata (s_axis_video_tdata),
    .s_axis_video_tuser (s_axis_video_tuser),
    .s_axis_video_tlast (s_axis_video_tlast),
    .cfg_enable         (cfg_enable),
    .nxt_width          (nxt_width),
    .nxt_expo_count     (nxt_expo_count),
    .nxt_expo_counted   (nxt_expo_counted),
    .nxt_expo_first     (nxt_expo_first),
    .nxt_sync           (nxt_sync),
    .nxt_restart        (nxt_restart),
    .nxt_ring           (nxt_ring),
    .act_bits           (act_bits),
    .act_clip           (act_clip),
    .act_black          (act_black),
    .space_ok           (space_ok),
    .state_ok           (state_ok),
    .frame_written      (frame_written),
    .wr_error           (wr_error),
    .fe_sof_take        (fe_sof_take),
    .flight             (u_geom.u_geom_checker.flight),
    .frame_beats        (u_geom.u_geom_checker.frame_beats),
    .frame_rows         (u_geom.u_geom_checker.frame_rows),
    .opening            (u_geom.u_geom_checker.opening),
    .fe_tag_err         (fe_tag_err),
    .fe_idle            (fe_idle),
    .frame_start        (frame_start),
    .frame_expo         (frame_expo),
    .frame_restart      (frame_restart),
    .frame_pass         (frame_pass),
    .frame_rd_buf       (frame_rd_buf),
    .frame_wr_buf       (frame_wr_buf),
    .state_take         (state_take),
    .in_valid           (in_valid),
    .in_ready           (in_ready),
    .in_sof             (in_sof),
    .in_tag             (in_tag),
    .geom_valid         (geom_valid),
    .geom_pad           (geom_pad),
    .geom_row_odd       (geom_row[0]),
    .geom_data          (geom_data),
    .m_valid            (m_valid),
    .m_sof              (m_sof),
    .m_eol              (m_eol),
    .m_eof              (m_eof),
    .m_pad              (m_pad),
    .m_cells            (m_cells)
);
