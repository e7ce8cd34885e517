// HDR motion unit checker

`include "dpl_hdr_defs.vh"

module dpl_hdr_motion_checker (
    input logic                       aclk,
    input logic                       aresetn,
    input logic [   `DPL_HDR_X_W-3:0] act_beats,
    input logic [   `DPL_HDR_Y_W-1:0] act_height,
    input logic                       act_phase_x,
    input logic                       act_phase_y,
    input logic                       space_ok,
    input logic                       s_valid,
    input logic                       s_sof,
    input logic                       s_eol,
    input logic                       s_eof,
    input logic                       s_pad,
    input logic                       m_valid,
    input logic                       m_sof,
    input logic                       m_eol,
    input logic                       m_eof,
    input logic                       m_pad,
    input logic [`DPL_HDR_DECS_W-1:0] m_decided,
    input logic                       flush_reg,
    input logic                       flush_take,
    input logic                       tail_step,
    input logic                       replay_step,
    input logic                       tail_first_reg,
    input logic                       hold_valid_reg,
    input logic                       step_a_write_reg,
    input logic                       step_a_read_reg,
    input logic [   `DPL_HDR_X_W-3:0] step_col_reg,
    input logic                       rep_b_write_reg,
    input logic                       rep_b_read_reg,
    input logic [   `DPL_HDR_X_W-3:0] rep_col_reg,
    input logic                       dec_a_read_reg,
    input logic                       dec_own_reg,
    input logic                       dec_pad_reg,
    input logic [ `DPL_HDR_LANES-1:0] moved_next
);

  localparam int LATENCY = `DPL_HDR_MOTION_LATENCY;
  localparam int FLUSH_LATENCY = LATENCY - 2;
  localparam int BEAT_W = `DPL_HDR_X_W - 2;
  localparam int ROW_W = `DPL_HDR_Y_W;
  localparam int DEC_W = `DPL_HDR_DEC_W;

  logic [BEAT_W-1:0] in_col;
  logic [ ROW_W-1:0] in_row;
  logic [BEAT_W-1:0] in_col_reg;
  logic [ ROW_W-1:0] in_row_reg;
  logic              in_eol_reg;
  logic              releases;
  logic [BEAT_W-1:0] out_col_reg;
  logic [ ROW_W-1:0] out_row_reg;
  logic              out_open_reg;
  logic [       1:0] frames_inside_reg;
  logic [  BEAT_W:0] flush_count_reg;
  logic              flush_reg_d;

  // Place each input beat in the frame
  assign in_col = s_sof ? '0 : (in_eol_reg ? '0 : in_col_reg + 1'b1);
  assign in_row = s_sof ? '0 : (in_eol_reg ? in_row_reg + 1'b1 : in_row_reg);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_col_reg <= '0;
      in_row_reg <= '0;
      in_eol_reg <= 1'b0;
    end else if (s_valid) begin
      in_col_reg <= in_col;
      in_row_reg <= in_row;
      in_eol_reg <= s_eol;
    end
  end

  // Every input beat past the first row, and with px = 1 past its lag beat,
  // releases one stored beat
  assign releases = (in_row > ROW_W'(1)) || (in_row == ROW_W'(1) && (!act_phase_x || in_col != '0));

  // Count output beats and rows
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      out_col_reg  <= '0;
      out_row_reg  <= '0;
      out_open_reg <= 1'b0;
    end else if (m_valid) begin
      if (m_eol) begin
        out_col_reg <= '0;
        out_row_reg <= m_eof ? '0 : out_row_reg + 1'b1;
      end else begin
        out_col_reg <= out_col_reg + 1'b1;
      end
      out_open_reg <= !m_eof;
    end
  end

  // Frames between their first input beat and their last output beat
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      frames_inside_reg <= '0;
    end else begin
      frames_inside_reg <= frames_inside_reg + 2'(s_valid && s_sof) - 2'(m_valid && m_eof);
    end
  end

  // Count the flush beats of each frame
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      flush_count_reg <= '0;
      flush_reg_d     <= 1'b0;
    end else begin
      flush_reg_d <= flush_reg;
      if (flush_reg && !flush_reg_d) begin
        flush_count_reg <= (BEAT_W + 1)'(flush_take);
      end else if (flush_take) begin
        flush_count_reg <= flush_count_reg + 1'b1;
      end
    end
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Input contract: whole rows of the frame's width, one frame at a time
  a_in_known :
  assert property (!$isunknown(s_valid));
  a_in_flags_known :
  assert property (s_valid |-> !$isunknown({s_sof, s_eol, s_eof, s_pad}));
  a_in_eol :
  assert property (s_valid |-> (s_eol == (in_col == act_beats - 1'b1)));
  a_in_eof :
  assert property (s_valid |-> (s_eof == (s_eol && in_row == act_height - 1'b1)));
  a_in_sof_first :
  assert property ((s_valid && !s_sof) |-> frames_inside_reg != 2'd0);
  a_frame_barrier :
  assert property ((s_valid && s_sof) |-> frames_inside_reg == 2'd0);
  a_no_input_in_flush :
  assert property (flush_reg |-> !s_valid);

  // Released beats leave a fixed time after the beat that releases them, and
  // flush beats a fixed time after a cycle with space
  a_release :
  assert property ((s_valid && releases) |-> ##LATENCY m_valid);
  a_emit_cause :
  assert property (m_valid |-> ($past(s_valid, LATENCY) || $past(flush_take, FLUSH_LATENCY)));
  a_flush_space :
  assert property ((tail_step || replay_step) |-> space_ok);
  a_tail_first :
  assert property (tail_step |-> (act_phase_x && !replay_step));

  // The flush replays one row, plus the lag beat with px = 1
  a_flush_length :
  assert property ((flush_reg_d && !flush_reg) |->
      flush_count_reg == (BEAT_W + 1)'(act_beats) + (BEAT_W + 1)'(act_phase_x));
  a_hold_empty_after_flush :
  assert property (replay_step |-> !hold_valid_reg);

  // One access a cycle to each buffer, inside the row
  a_first_port :
  assert property (!(step_a_write_reg && step_a_read_reg));
  a_first_addr :
  assert property ((step_a_write_reg || step_a_read_reg) |-> step_col_reg < act_beats);
  a_second_port :
  assert property (!(rep_b_write_reg && rep_b_read_reg));
  a_second_addr :
  assert property ((rep_b_write_reg || rep_b_read_reg) |-> rep_col_reg < act_beats);

  // Output framing: exactly W/4 x H beats in raster order
  a_out_known :
  assert property (!$isunknown({m_valid, m_sof, m_eol, m_eof}));
  a_out_payload_known :
  assert property (m_valid |-> !$isunknown(m_pad));
  a_out_flags_valid :
  assert property ((m_sof || m_eol || m_eof) |-> m_valid);
  a_out_eof_is_eol :
  assert property (m_eof |-> m_eol);
  a_out_sof_opens :
  assert property (m_valid |-> (m_sof == !out_open_reg));
  a_out_row_beats :
  assert property (m_valid |-> (m_eol == (out_col_reg == act_beats - 1'b1)));
  a_out_frame_rows :
  assert property ((m_valid && m_eol) |-> (m_eof == (out_row_reg == act_height - 1'b1)));
  a_out_in_frame :
  assert property (m_valid |-> frames_inside_reg != 2'd0);

  // Grid phases and frame shapes
  c_phase_00 :
  cover property (s_valid && s_sof && !act_phase_x && !act_phase_y);
  c_phase_10 :
  cover property (s_valid && s_sof && act_phase_x && !act_phase_y);
  c_phase_01 :
  cover property (s_valid && s_sof && !act_phase_x && act_phase_y);
  c_phase_11 :
  cover property (s_valid && s_sof && act_phase_x && act_phase_y);
  c_odd_beats :
  cover property (s_valid && s_sof && act_beats[0]);
  c_odd_height :
  cover property (s_valid && s_sof && act_height[0]);

  // Half blocks: the top row alone with py = 1, the last row alone at the
  // flush, and the flush of a row decided with its partner
  c_top_alone :
  cover property (dec_own_reg && !dec_a_read_reg);
  c_flush_alone :
  cover property (replay_step && tail_first_reg);
  c_flush_partner :
  cover property (replay_step && !tail_first_reg);
  c_flush_lag_beat :
  cover property (tail_step);
  c_flush_stall :
  cover property (flush_reg && !space_ok);

  // Decisions, also with pads in the block
  c_moved :
  cover property ((dec_a_read_reg || dec_own_reg) && moved_next != '0);
  c_still :
  cover property ((dec_a_read_reg || dec_own_reg) && moved_next == '0);
  c_split :
  cover property ((dec_a_read_reg || dec_own_reg) && moved_next != '0 && moved_next != '1);
  c_pad_decided :
  cover property (dec_own_reg && dec_pad_reg && moved_next != '0);
  c_out_pad :
  cover property (m_valid && m_pad && m_decided[DEC_W-1]);

endmodule

bind dpl_hdr_motion dpl_hdr_motion_checker u_hdr_motion_checker (
    .aclk            (aclk),
    .aresetn         (aresetn),
    .act_beats       (act_width[`DPL_HDR_X_W-1:2]),
    .act_height      (act_height),
    .act_phase_x     (act_phase_x),
    .act_phase_y     (act_phase_y),
    .space_ok        (space_ok),
    .s_valid         (s_valid),
    .s_sof           (s_sof),
    .s_eol           (s_eol),
    .s_eof           (s_eof),
    .s_pad           (s_pad),
    .m_valid         (m_valid),
    .m_sof           (m_sof),
    .m_eol           (m_eol),
    .m_eof           (m_eof),
    .m_pad           (m_pad),
    .m_decided       (m_decided),
    .flush_reg       (flush_reg),
    .flush_take      (flush_take),
    .tail_step       (tail_step),
    .replay_step     (replay_step),
    .tail_first_reg  (tail_first_reg),
    .hold_valid_reg  (hold_valid_reg),
    .step_a_write_reg(step_a_write_reg),
    .step_a_read_reg (step_a_read_reg),
    .step_col_reg    (step_col_reg),
    .rep_b_write_reg (rep_b_write_reg),
    .rep_b_read_reg  (rep_b_read_reg),
    .rep_col_reg     (rep_col_reg),
    .dec_a_read_reg  (dec_a_read_reg),
    .dec_own_reg     (dec_own_reg),
    .dec_pad_reg     (dec_pad_reg),
    .moved_next      (moved_next)
);
