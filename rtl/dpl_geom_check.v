// Video geometry checker

module dpl_geom_check #(
    parameter X_W       = 13,
    parameter Y_W       = 14,
    parameter ERR_W     = 6,
    parameter DATA_W    = 64,
    parameter SOF_SPLIT = 0,
    parameter TAG_W     = 2,
    parameter TAG_LSB   = DATA_W - TAG_W
) (
    input  wire              aclk,
    input  wire              aresetn,
    input  wire              s_valid,
    output reg               s_ready,
    input  wire [DATA_W-1:0] s_data,
    input  wire              s_sof,
    input  wire              s_eol,
    input  wire              cfg_enable,
    // Widths are whole beats, so the two low bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   X_W-1:0] nxt_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   Y_W-1:0] nxt_height,
    input  wire              space_ok,
    input  wire              frame_written,
    output reg               sof_take,
    // Tag bits of the start of frame, held from sof_take (SOF_SPLIT only)
    output wire [ TAG_W-1:0] sof_tag,
    // Combinational, high in the cycle a beat or pad is sent, before m_valid
    output wire              admit,
    output reg  [ ERR_W-1:0] fe_err,
    output reg               fe_idle,
    output reg               m_valid,
    output reg               m_sof,
    output reg               m_eol,
    output reg               m_eof,
    output reg               m_pad,
    output reg  [       1:0] m_row,
    output reg  [DATA_W-1:0] m_data
);

  localparam BEAT_W = X_W - 2;
  localparam ROW_W = Y_W;
  localparam SPLIT = (SOF_SPLIT != 0);
  localparam STATE_W = SPLIT ? 3 : 2;

  localparam [STATE_W-1:0] ST_WAIT = 0;
  localparam [STATE_W-1:0] ST_LINE = 1;
  localparam [STATE_W-1:0] ST_EXCESS = 2;
  localparam [STATE_W-1:0] ST_PAD = 3;

  // The open state exists only with SOF_SPLIT. Without it the code folds onto
  // ST_WAIT, so every use is gated by SPLIT.
  localparam [2:0] OPEN_CODE = 3'd4;
  localparam [STATE_W-1:0] ST_OPEN = OPEN_CODE[STATE_W-1:0];

  // Bit of each geometry code in fe_err
  localparam ERR_SHORT_LINE = 0;
  localparam ERR_LONG_LINE = 1;
  localparam ERR_MISSING_EOL = 2;
  localparam ERR_EARLY_SOF = 3;
  localparam ERR_EXTRA_LINES = 4;
  localparam ERR_NO_SOF = 5;

  // Control state
  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg                pad_frame_reg;
  reg                pad_frame_next;
  reg                excess_final_reg;
  reg                excess_final_next;
  reg                after_frame_reg;
  reg                after_frame_next;
  reg                extra_seen_reg;
  reg                extra_seen_next;
  reg                nosof_seen_reg;
  reg                nosof_seen_next;
  reg  [  ROW_W-1:0] nosof_lines_reg;
  reg  [  ROW_W-1:0] nosof_lines_next;
  reg                in_flight_reg;

  // Position in the frame and its latched geometry
  reg  [ BEAT_W-1:0] beat_reg;
  reg  [ BEAT_W-1:0] beat_next;
  reg  [  ROW_W-1:0] row_reg;
  reg  [  ROW_W-1:0] row_next;
  reg  [ BEAT_W-1:0] beat_last_reg;
  reg  [ BEAT_W-1:0] beat_last_next;
  reg  [  ROW_W-1:0] row_last_reg;
  reg  [  ROW_W-1:0] row_last_next;

  // Events of this cycle
  reg                emit;
  reg                emit_sof;
  reg                emit_eol;
  reg                emit_eof;
  reg                emit_pad;
  reg  [        1:0] emit_row;
  reg                first_beat;
  reg  [  ERR_W-1:0] err_next;

  wire               take = s_valid && s_ready;
  wire               opening = SPLIT && (state_reg == ST_OPEN);
  wire               at_beat_last = (beat_reg == beat_last_reg);
  wire               at_row_last = (row_reg == row_last_reg);
  wire               nosof_at_last = (nosof_lines_reg == row_last_reg);
  wire               in_flight_next = sof_take || (in_flight_reg && !frame_written);

  // Handle a start of frame. With SOF_SPLIT the beat stays at the head of the
  // input until the open state admits it.
  wire               sof_handle = SPLIT ? (s_valid && s_sof && !in_flight_reg) : (take && s_sof);

  // Decide readiness. A start of frame inside a frame stays in the input
  // register until the open frame is padded out.
  always @(*) begin
    s_ready = 1'b1;
    if (opening) begin
      s_ready = space_ok;
    end else if (cfg_enable) begin
      case (state_reg)
        ST_WAIT:   s_ready = !s_sof || (!SPLIT && !in_flight_reg && space_ok);
        ST_LINE:   s_ready = !s_sof && space_ok;
        ST_EXCESS: s_ready = !s_sof;
        default:   s_ready = 1'b0;
      endcase
    end
  end

  // Sequence input beats, pad beats and drops
  always @(*) begin
    state_next        = state_reg;
    pad_frame_next    = pad_frame_reg;
    excess_final_next = excess_final_reg;
    after_frame_next  = after_frame_reg;
    extra_seen_next   = extra_seen_reg;
    nosof_seen_next   = nosof_seen_reg;
    nosof_lines_next  = nosof_lines_reg;
    beat_next         = beat_reg;
    row_next          = row_reg;
    beat_last_next    = beat_last_reg;
    row_last_next     = row_last_reg;
    emit              = 1'b0;
    emit_sof          = 1'b0;
    emit_eol          = at_beat_last;
    emit_eof          = at_beat_last && at_row_last;
    emit_pad          = 1'b0;
    emit_row          = row_reg[1:0];
    first_beat        = 1'b0;
    sof_take          = 1'b0;
    err_next          = {ERR_W{1'b0}};

    if (opening) begin
      // Admit the held start of frame, enabled or not
      first_beat = take;
    end else begin
      case (state_reg)
        ST_WAIT: begin
          if (!cfg_enable) begin
            after_frame_next = 1'b0;
          end else if (sof_handle) begin
            // Open a frame with its own geometry
            sof_take         = 1'b1;
            after_frame_next = 1'b0;
            extra_seen_next  = 1'b0;
            nosof_seen_next  = 1'b0;
            nosof_lines_next = {ROW_W{1'b0}};
            beat_last_next   = nxt_width[X_W-1:2] - 1'b1;
            row_last_next    = nxt_height - 1'b1;
            if (SPLIT) begin
              state_next = ST_OPEN;
            end else begin
              first_beat = 1'b1;
            end
          end else if (take && after_frame_reg) begin
            // Drop beats between frames
            if (!extra_seen_reg) begin
              err_next[ERR_EXTRA_LINES] = 1'b1;
              extra_seen_next           = 1'b1;
            end
            if (s_eol && !nosof_seen_reg) begin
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
          end else if (s_valid && s_sof) begin
            err_next[ERR_EARLY_SOF] = 1'b1;
            state_next              = ST_PAD;
            pad_frame_next          = 1'b1;
          end else if (take) begin
            emit = 1'b1;
            if (at_beat_last) begin
              beat_next = {BEAT_W{1'b0}};
              row_next  = row_reg + 1'b1;
              if (!s_eol) begin
                state_next        = ST_EXCESS;
                excess_final_next = at_row_last;
              end else if (at_row_last) begin
                state_next       = ST_WAIT;
                after_frame_next = 1'b1;
              end
            end else begin
              beat_next = beat_reg + 1'b1;
              if (s_eol) begin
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
          end else if (s_valid && s_sof) begin
            err_next[ERR_MISSING_EOL] = 1'b1;
            if (excess_final_reg) begin
              state_next = ST_WAIT;
            end else begin
              err_next[ERR_EARLY_SOF] = 1'b1;
              state_next              = ST_PAD;
              pad_frame_next          = 1'b1;
            end
          end else if (take && s_eol) begin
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
          // Pad the line, or the rest of the frame once it is cut short
          if (!cfg_enable) begin
            pad_frame_next = 1'b1;
          end
          if (space_ok) begin
            emit     = 1'b1;
            emit_pad = 1'b1;
            if (at_beat_last) begin
              beat_next = {BEAT_W{1'b0}};
              row_next  = row_reg + 1'b1;
              if (at_row_last) begin
                state_next       = ST_WAIT;
                after_frame_next = cfg_enable && !pad_frame_reg;
              end else if (cfg_enable && !pad_frame_reg) begin
                state_next = ST_LINE;
              end
            end else begin
              beat_next = beat_reg + 1'b1;
            end
          end
        end
      endcase
    end

    // Send the first beat of a frame. A disable before the admit pads out the
    // whole frame without a code, as a disable inside a line does.
    if (first_beat) begin
      emit      = 1'b1;
      emit_sof  = 1'b1;
      emit_eol  = 1'b0;
      emit_eof  = 1'b0;
      emit_row  = 2'd0;
      beat_next = {{(BEAT_W - 1) {1'b0}}, 1'b1};
      row_next  = {ROW_W{1'b0}};
      if (!cfg_enable) begin
        state_next     = ST_PAD;
        pad_frame_next = 1'b1;
      end else if (s_eol) begin
        err_next[ERR_SHORT_LINE] = 1'b1;
        state_next               = ST_PAD;
        pad_frame_next           = 1'b0;
      end else begin
        state_next = ST_LINE;
      end
    end
  end

  assign admit = emit;

  // The frame is closed once its last beat has left, even while the excess
  // of its last line is still being dropped
  wire frame_closed_next = (state_next == ST_WAIT) ||
      ((state_next == ST_EXCESS) && excess_final_next);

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
      in_flight_reg    <= 1'b0;
      beat_reg         <= {BEAT_W{1'b0}};
      row_reg          <= {ROW_W{1'b0}};
      beat_last_reg    <= {BEAT_W{1'b0}};
      row_last_reg     <= {ROW_W{1'b0}};
      fe_err           <= {ERR_W{1'b0}};
      fe_idle          <= 1'b1;
      m_valid          <= 1'b0;
    end else begin
      state_reg        <= state_next;
      pad_frame_reg    <= pad_frame_next;
      excess_final_reg <= excess_final_next;
      after_frame_reg  <= after_frame_next;
      extra_seen_reg   <= extra_seen_next;
      nosof_seen_reg   <= nosof_seen_next;
      nosof_lines_reg  <= nosof_lines_next;
      in_flight_reg    <= in_flight_next;
      beat_reg         <= beat_next;
      row_reg          <= row_next;
      beat_last_reg    <= beat_last_next;
      row_last_reg     <= row_last_next;
      fe_err           <= err_next;
      fe_idle          <= frame_closed_next && !in_flight_next;
      m_valid          <= emit;
    end
  end

  // Register the emitted beat
  always @(posedge aclk) begin
    if (emit) begin
      m_sof  <= emit_sof;
      m_eol  <= emit_eol;
      m_eof  <= emit_eof;
      m_pad  <= emit_pad;
      m_row  <= emit_row;
      m_data <= s_data;
    end
  end

  // Hold the tag of the frame being opened
  generate
    if (SPLIT) begin : g_tag
      reg [TAG_W-1:0] sof_tag_reg;

      always @(posedge aclk) begin
        if (sof_take) begin
          sof_tag_reg <= s_data[TAG_LSB+:TAG_W];
        end
      end

      assign sof_tag = sof_tag_reg;
    end else begin : g_no_tag
      assign sof_tag = {TAG_W{1'b0}};
    end
  endgenerate

endmodule
