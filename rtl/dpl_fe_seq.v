// Front-end geometry checker

`include "dpl_defs.vh"

module dpl_fe_seq (
    input  wire                aclk,
    input  wire                aresetn,
    input  wire                s_axis_video_tvalid,
    output wire                s_axis_video_tready,
    input  wire [        63:0] s_axis_video_tdata,
    input  wire [         0:0] s_axis_video_tuser,
    input  wire                s_axis_video_tlast,
    input  wire                cfg_enable,
    // Widths are whole beats, so the two low bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DPL_X_W-1:0] nxt_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`DPL_Y_W-1:0] nxt_height,
    input  wire [`DPL_X_W-1:0] nxt_x0,
    input  wire [`DPL_Y_W-2:0] nxt_y0,
    input  wire                frame_retired,
    input  wire                dma_entry_free,
    input  wire                space_ok,
    output wire                fe_sof_accept,
    output reg                 fe_frame_start,
    output reg  [         5:0] fe_err,
    output reg                 fe_idle,
    output reg                 m_valid,
    output reg                 m_first,
    output reg                 m_eol,
    output reg                 m_last,
    output reg                 m_pad,
    output reg                 m_row_odd,
    output reg  [        63:0] m_data,
    output reg                 m_walk,
    output reg                 m_walk_first,
    output reg                 m_walk_eol
);

  localparam BEAT_W = `DPL_X_W - 2;
  localparam ROW_W = `DPL_Y_W;
  localparam DROP_W = `DPL_Y_W - 1;

  // Count down after each list-walk beat, so that the next frame's walk
  // starts only once the matcher has compared the previous frame's last beat
  localparam [2:0] SETTLE = 3'd7;

  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_LINE = 2'd1;
  localparam [1:0] ST_EXCESS = 2'd2;
  localparam [1:0] ST_PAD = 2'd3;

  localparam ERR_SHORT_LINE = `DPL_ERR_SHORT_LINE - 1;
  localparam ERR_LONG_LINE = `DPL_ERR_LONG_LINE - 1;
  localparam ERR_MISSING_EOL = `DPL_ERR_MISSING_EOL - 1;
  localparam ERR_EARLY_SOF = `DPL_ERR_EARLY_SOF - 1;
  localparam ERR_EXTRA_LINES = `DPL_ERR_EXTRA_LINES - 1;
  localparam ERR_NO_SOF = `DPL_ERR_NO_SOF - 1;

  // Control state
  reg  [       1:0] state_reg;
  reg  [       1:0] state_next;
  reg               pad_frame_reg;
  reg               pad_frame_next;
  reg               excess_final_reg;
  reg               excess_final_next;
  reg               after_frame_reg;
  reg               after_frame_next;
  reg               extra_seen_reg;
  reg               extra_seen_next;
  reg               nosof_seen_reg;
  reg               nosof_seen_next;
  reg  [ ROW_W-1:0] nosof_lines_reg;
  reg  [ ROW_W-1:0] nosof_lines_next;
  reg               armed_reg;
  reg               armed_next;
  reg  [       1:0] in_flight_reg;
  reg  [       2:0] settle_reg;

  // Position in the input frame
  reg  [BEAT_W-1:0] beat_reg;
  reg  [BEAT_W-1:0] beat_next;
  reg  [ ROW_W-1:0] row_reg;
  reg  [ ROW_W-1:0] row_next;
  reg  [DROP_W-1:0] drop_rows_reg;
  reg  [DROP_W-1:0] drop_rows_next;
  reg               skip_reg;
  reg               skip_next;

  // Pad beats still owed at the end of the last kept row
  reg  [BEAT_W-1:0] tail_left_reg;
  reg  [BEAT_W-1:0] tail_left_next;
  reg               tail_end_reg;
  reg               tail_end_next;

  // Geometry of the open frame
  reg  [BEAT_W-1:0] beat_last_reg;
  reg  [BEAT_W-1:0] beat_last_next;
  reg  [ ROW_W-1:0] row_last_reg;
  reg  [ ROW_W-1:0] row_last_next;
  reg               skip_any_reg;
  reg               skip_any_next;
  reg  [BEAT_W-1:0] skip_last_reg;
  reg  [BEAT_W-1:0] skip_last_next;
  reg  [BEAT_W-1:0] tail_beats_reg;
  reg  [BEAT_W-1:0] tail_beats_next;

  // Events of this cycle
  reg               port_ready;
  reg               emit;
  reg               emit_pad;
  reg               emit_first;
  reg               emit_row_odd;
  reg               emit_eol;
  reg               emit_end;
  reg               walk;
  reg               walk_first;
  reg               walk_eol;
  reg               sof_take;
  reg  [       5:0] err_next;

  wire              port_accept = s_axis_video_tvalid && s_axis_video_tready;
  wire              in_sof = s_axis_video_tuser[0];
  wire              barrier_ok = (in_flight_reg == 2'd0) && dma_entry_free && !fe_frame_start;
  wire              gate = space_ok && (armed_reg || barrier_ok);
  wire              gate_new = space_ok && barrier_ok;
  wire              row_kept = (drop_rows_reg == {DROP_W{1'b0}});
  wire              at_beat_last = (beat_reg == beat_last_reg);
  wire              at_row_last = (row_reg == row_last_reg);
  wire              nosof_at_last = (nosof_lines_reg == row_last_reg);
  wire              new_kept = (nxt_y0 == {DROP_W{1'b0}});
  wire              tail_busy = (tail_left_reg != {BEAT_W{1'b0}});
  wire              tail_step = tail_busy && space_ok;
  wire              settled = (settle_reg == 3'd0);

  // Beats left of the one holding pixel x0 are only walked, and the rest of
  // a kept row waits for the previous row's tail
  wire              walk_only = !row_kept || skip_reg;
  wire              slot_ok = gate && !tail_busy;
  wire              row_tail = row_kept && (tail_beats_reg != {BEAT_W{1'b0}});
  wire              skip_more = skip_reg && (beat_reg != skip_last_reg);
  wire              row_cut = !row_kept && (pad_frame_reg || !cfg_enable);

  // Crop geometry of a frame accepted in this cycle
  wire [BEAT_W-1:0] new_skip = nxt_x0[`DPL_X_W-1:2];
  wire              new_part = (nxt_x0[1:0] != 2'd0);
  wire              new_emit = new_kept && (new_skip == {BEAT_W{1'b0}});

  // Decide readiness
  always @(*) begin
    port_ready = 1'b1;
    if (cfg_enable) begin
      case (state_reg)
        ST_WAIT:   port_ready = settled && !tail_busy && (!new_emit || gate_new);
        ST_LINE:   port_ready = !in_sof && (walk_only || slot_ok);
        ST_EXCESS: port_ready = !in_sof;
        default:   port_ready = 1'b0;
      endcase
    end
  end

  // Refuse a start of frame inside a frame until the open frame is padded out.
  // The register block keeps one snapshot, and the open frame may not have
  // passed its barrier yet. This is the only path from tuser to tready.
  assign s_axis_video_tready = aresetn && port_ready;

  // Sequence input beats, pad beats and drops
  always @(*) begin
    state_next        = state_reg;
    pad_frame_next    = pad_frame_reg;
    excess_final_next = excess_final_reg;
    after_frame_next  = after_frame_reg;
    extra_seen_next   = extra_seen_reg;
    nosof_seen_next   = nosof_seen_reg;
    nosof_lines_next  = nosof_lines_reg;
    armed_next        = armed_reg;
    beat_next         = beat_reg;
    row_next          = row_reg;
    drop_rows_next    = drop_rows_reg;
    skip_next         = skip_reg;
    tail_left_next    = tail_left_reg;
    tail_end_next     = tail_end_reg;
    beat_last_next    = beat_last_reg;
    row_last_next     = row_last_reg;
    skip_any_next     = skip_any_reg;
    skip_last_next    = skip_last_reg;
    tail_beats_next   = tail_beats_reg;
    emit              = 1'b0;
    emit_pad          = 1'b0;
    emit_first        = !armed_reg;
    emit_row_odd      = row_reg[0];
    emit_eol          = at_beat_last && !row_tail;
    emit_end          = at_beat_last && !row_tail && at_row_last;
    walk              = 1'b0;
    walk_first        = 1'b0;
    walk_eol          = at_beat_last;
    sof_take          = 1'b0;
    err_next          = 6'd0;

    case (state_reg)
      ST_WAIT: begin
        if (!cfg_enable) begin
          after_frame_next = 1'b0;
        end else if (port_accept && in_sof) begin
          // Open a frame at the start-of-frame beat
          sof_take         = 1'b1;
          armed_next       = new_emit;
          after_frame_next = 1'b0;
          extra_seen_next  = 1'b0;
          nosof_seen_next  = 1'b0;
          nosof_lines_next = {ROW_W{1'b0}};
          beat_last_next   = nxt_width[`DPL_X_W-1:2] - 1'b1;
          row_last_next    = nxt_height - 1'b1;
          skip_any_next    = (new_skip != {BEAT_W{1'b0}});
          skip_last_next   = new_skip - 1'b1;
          tail_beats_next  = new_skip + {{(BEAT_W - 1) {1'b0}}, new_part};
          row_next         = {ROW_W{1'b0}};
          beat_next        = {{(BEAT_W - 1) {1'b0}}, 1'b1};
          drop_rows_next   = nxt_y0;
          skip_next        = (new_skip[BEAT_W-1:1] != {(BEAT_W - 1) {1'b0}});
          walk             = 1'b1;
          walk_first       = 1'b1;
          walk_eol         = 1'b0;
          emit             = new_emit;
          emit_first       = 1'b1;
          emit_row_odd     = 1'b0;
          emit_eol         = 1'b0;
          emit_end         = 1'b0;
          if (s_axis_video_tlast) begin
            err_next[ERR_SHORT_LINE] = 1'b1;
            state_next               = ST_PAD;
            pad_frame_next           = 1'b0;
          end else begin
            state_next = ST_LINE;
          end
        end else if (port_accept && after_frame_reg) begin
          // Drop beats between frames
          if (!extra_seen_reg) begin
            err_next[ERR_EXTRA_LINES] = 1'b1;
            extra_seen_next           = 1'b1;
          end
          if (s_axis_video_tlast && !nosof_seen_reg) begin
            nosof_lines_next = nosof_lines_reg + 1'b1;
            if (nosof_at_last) begin
              err_next[ERR_NO_SOF] = 1'b1;
              nosof_seen_next      = 1'b1;
            end
          end
        end
      end

      ST_LINE: begin
        if (!cfg_enable) begin
          state_next     = ST_PAD;
          pad_frame_next = 1'b1;
        end else if (s_axis_video_tvalid && in_sof) begin
          err_next[ERR_EARLY_SOF] = 1'b1;
          state_next              = ST_PAD;
          pad_frame_next          = 1'b1;
        end else if (port_accept) begin
          walk = 1'b1;
          emit = !walk_only;
          if (!walk_only) begin
            armed_next = 1'b1;
          end
          if (at_beat_last) begin
            beat_next = {BEAT_W{1'b0}};
            row_next  = row_reg + 1'b1;
            skip_next = skip_any_reg;
            if (!row_kept) begin
              drop_rows_next = drop_rows_reg - 1'b1;
            end else begin
              tail_left_next = tail_beats_reg;
              tail_end_next  = at_row_last;
            end
            if (!s_axis_video_tlast) begin
              state_next        = ST_EXCESS;
              excess_final_next = at_row_last;
            end else if (at_row_last) begin
              state_next       = ST_WAIT;
              after_frame_next = 1'b1;
            end
          end else begin
            beat_next = beat_reg + 1'b1;
            skip_next = skip_more;
            if (s_axis_video_tlast) begin
              err_next[ERR_SHORT_LINE] = 1'b1;
              state_next               = ST_PAD;
              pad_frame_next           = 1'b0;
            end
          end
        end
      end

      ST_EXCESS: begin
        if (!cfg_enable) begin
          if (excess_final_reg) begin
            state_next = ST_WAIT;
          end else begin
            state_next     = ST_PAD;
            pad_frame_next = 1'b1;
          end
        end else if (s_axis_video_tvalid && in_sof) begin
          err_next[ERR_MISSING_EOL] = 1'b1;
          if (excess_final_reg) begin
            state_next = ST_WAIT;
          end else begin
            err_next[ERR_EARLY_SOF] = 1'b1;
            state_next              = ST_PAD;
            pad_frame_next          = 1'b1;
          end
        end else if (port_accept && s_axis_video_tlast) begin
          err_next[ERR_LONG_LINE] = 1'b1;
          if (excess_final_reg) begin
            state_next       = ST_WAIT;
            after_frame_next = 1'b1;
          end else begin
            state_next = ST_LINE;
          end
        end
      end

      default: begin
        // Pad beat by beat, and skip a dropped row in one cycle once the frame
        // is cut short, because no later pixel can then be corrected
        if (!cfg_enable) begin
          pad_frame_next = 1'b1;
        end
        if (row_cut || walk_only || slot_ok) begin
          walk     = !row_cut;
          emit     = !walk_only;
          emit_pad = 1'b1;
          if (!walk_only) begin
            armed_next = 1'b1;
          end
          if (at_beat_last || row_cut) begin
            beat_next = {BEAT_W{1'b0}};
            row_next  = row_reg + 1'b1;
            skip_next = skip_any_reg;
            if (!row_kept) begin
              drop_rows_next = drop_rows_reg - 1'b1;
            end else begin
              tail_left_next = tail_beats_reg;
              tail_end_next  = at_row_last;
            end
            if (at_row_last) begin
              state_next       = ST_WAIT;
              after_frame_next = cfg_enable && !pad_frame_reg;
            end else if (!pad_frame_reg && cfg_enable) begin
              state_next = ST_LINE;
            end
          end else begin
            beat_next = beat_reg + 1'b1;
            skip_next = skip_more;
          end
        end
      end
    endcase

    // Emit the pad tail of the last kept row, one beat a cycle with space,
    // while the next row's dropped beats are walked
    if (tail_step) begin
      emit           = 1'b1;
      emit_pad       = 1'b1;
      emit_first     = 1'b0;
      emit_eol       = (tail_left_reg == {{(BEAT_W - 1) {1'b0}}, 1'b1});
      emit_end       = emit_eol && tail_end_reg;
      tail_left_next = tail_left_reg - 1'b1;
    end
  end

  assign fe_sof_accept = sof_take;

  // Update the control state
  always @(posedge aclk) begin
    if (!aresetn) begin
      state_reg        <= ST_WAIT;
      pad_frame_reg    <= 1'b0;
      excess_final_reg <= 1'b0;
      after_frame_reg  <= 1'b0;
      extra_seen_reg   <= 1'b0;
      nosof_seen_reg   <= 1'b0;
      nosof_lines_reg  <= {ROW_W{1'b0}};
      armed_reg        <= 1'b0;
      in_flight_reg    <= 2'd0;
      settle_reg       <= 3'd0;
      beat_reg         <= {BEAT_W{1'b0}};
      row_reg          <= {ROW_W{1'b0}};
      drop_rows_reg    <= {DROP_W{1'b0}};
      skip_reg         <= 1'b0;
      tail_left_reg    <= {BEAT_W{1'b0}};
      tail_end_reg     <= 1'b0;
      beat_last_reg    <= {BEAT_W{1'b0}};
      row_last_reg     <= {ROW_W{1'b0}};
      skip_any_reg     <= 1'b0;
      skip_last_reg    <= {BEAT_W{1'b0}};
      tail_beats_reg   <= {BEAT_W{1'b0}};
      fe_frame_start   <= 1'b0;
      fe_err           <= 6'd0;
      fe_idle          <= 1'b1;
      m_valid          <= 1'b0;
      m_walk           <= 1'b0;
    end else begin
      state_reg <= state_next;
      pad_frame_reg <= pad_frame_next;
      excess_final_reg <= excess_final_next;
      after_frame_reg <= after_frame_next;
      extra_seen_reg <= extra_seen_next;
      nosof_seen_reg <= nosof_seen_next;
      nosof_lines_reg <= nosof_lines_next;
      armed_reg <= armed_next;
      in_flight_reg <= in_flight_reg + {1'b0, fe_frame_start} - {1'b0, frame_retired};
      settle_reg <= walk ? SETTLE : settle_reg - {2'b00, !settled};
      beat_reg <= beat_next;
      row_reg <= row_next;
      drop_rows_reg <= drop_rows_next;
      skip_reg <= skip_next;
      tail_left_reg <= tail_left_next;
      tail_end_reg <= tail_end_next;
      beat_last_reg <= beat_last_next;
      row_last_reg <= row_last_next;
      skip_any_reg <= skip_any_next;
      skip_last_reg <= skip_last_next;
      tail_beats_reg <= tail_beats_next;
      fe_frame_start <= emit && emit_first;
      fe_err <= err_next;
      // A frame is closed once its last beat has left, also while the excess
      // of its last line is still being dropped
      fe_idle          <= ((state_next == ST_WAIT) ||
          ((state_next == ST_EXCESS) && excess_final_next)) && (in_flight_reg == 2'd0) &&
          (tail_left_next == {BEAT_W{1'b0}}) && !fe_frame_start && !(emit && emit_first);
      m_valid <= emit;
      m_walk <= walk;
    end
  end

  // Register the emitted beat and the walked position
  always @(posedge aclk) begin
    if (emit) begin
      m_first   <= emit_first;
      m_eol     <= emit_eol;
      m_last    <= emit_end;
      m_pad     <= emit_pad;
      m_row_odd <= emit_row_odd;
      m_data    <= s_axis_video_tdata;
    end
    if (walk) begin
      m_walk_first <= walk_first;
      m_walk_eol   <= walk_eol;
    end
  end

endmodule
