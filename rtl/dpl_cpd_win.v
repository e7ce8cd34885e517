// Color-polarization line buffers and window

`include "dpl_cpd_defs.vh"

module dpl_cpd_win (
    input  wire                                      aclk,
    input  wire                                      aresetn,
    // Widths are whole beats, so the two low bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                  `DPL_CPD_X_W-1:0] act_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  `DPL_CPD_Y_W-1:0] act_height,
    input  wire                                      act_mode,
    input  wire                                      space_ok,
    input  wire                                      s_valid,
    input  wire                                      s_sof,
    input  wire                                      s_eol,
    input  wire                                      s_eof,
    input  wire [`DPL_CPD_LANES*`DPL_CPD_CELL_W-1:0] s_pixels,
    output reg                                       m_valid,
    output reg                                       m_sof,
    output reg                                       m_eol,
    output reg                                       m_eof,
    output reg  [                               1:0] m_row,
    output reg  [                `DPL_CPD_WIN_W-1:0] m_window
);

  localparam LANES = `DPL_CPD_LANES;
  localparam CELL_W = `DPL_CPD_CELL_W;
  localparam X_W = `DPL_CPD_X_W;
  localparam ROW_W = `DPL_CPD_Y_W;
  localparam WIN_ROWS = `DPL_CPD_WIN_ROWS;
  localparam WIN_COLS = `DPL_CPD_WIN_COLS;

  // Window reach: three rows and columns on either side of a beat
  localparam REACH = (WIN_ROWS - 1) / 2;
  localparam PERIOD = 4;

  // Line buffers: the specification's widest line, two beats to a word
  localparam MAX_WIDTH = 5376;
  localparam LB_ROWS = WIN_ROWS - 1;
  localparam LB_DEPTH = MAX_WIDTH / (2 * LANES);
  localparam LB_ADDR_W = $clog2(LB_DEPTH);
  localparam BEAT_W = X_W - 2;
  localparam PAIR_W = BEAT_W - 1;

  // Input row of center row 0
  localparam [ROW_W-1:0] ROW_C0 = REACH;
  localparam [ROW_W-1:0] ROW_PHASE = PERIOD - 1;
  localparam [ROW_W-1:0] ROW_TWO = 2;

  // Beat description carried beside its column
  localparam M_EMIT = 0;
  localparam M_FIRST = 1;
  localparam M_LAST = 2;
  localparam M_SOF = 3;
  localparam M_EOF = 4;
  localparam M_ROW = 5;
  localparam M_TOP = 7;
  localparam M_BOTTOM = M_TOP + REACH;
  localparam META_W = M_BOTTOM + REACH;

  // Frame constants
  reg  [                  BEAT_W-1:0] beats_m1_reg;
  reg                                 odd_beats_reg;
  reg  [                  PAIR_W-1:0] pairs_m1_reg;
  reg  [                   ROW_W-1:0] height_reg;
  reg  [                   ROW_W-1:0] height_p1_reg;
  reg  [                   ROW_W-1:0] height_p2_reg;
  reg  [                   ROW_W-1:0] eof_row_reg;
  reg                                 super_reg;
  reg  [                         1:0] flush_rows_init_reg;

  // Tokens: input beats, flush beats and closes of a row's last beat
  reg  [                         1:0] flush_rows_reg;
  reg  [                  BEAT_W-1:0] flush_left_reg;
  reg                                 close_pending_reg;
  wire                                flush_take;
  wire                                close_take;
  wire                                beat_take;
  wire                                token_eol;

  // Input stage
  reg                                 in_token_reg;
  reg                                 in_beat_token_reg;
  reg                                 in_eol_reg;
  reg  [                  BEAT_W-1:0] in_beat_reg;
  reg  [                   ROW_W-1:0] in_row_reg;
  reg  [            LANES*CELL_W-1:0] in_cells_reg;
  reg  [                  BEAT_W-1:0] beat_next;
  reg  [                   ROW_W-1:0] row_next;

  // Line buffer stage
  reg                                 lb_shift_reg;
  reg                                 lb_hold_reg;
  reg                                 lb_tail_reg;
  reg                                 lb_rd_reg;
  reg                                 lb_wr_reg;
  reg  [               LB_ADDR_W-1:0] lb_addr_reg;
  reg  [            LANES*CELL_W-1:0] lb_cells_reg;
  reg  [                  META_W-1:0] lb_meta_reg;
  reg  [                  META_W-1:0] meta_next;

  // Window stage
  reg  [                  META_W-1:0] col_new_meta_reg;
  reg  [                  META_W-1:0] col_mid_meta_reg;
  reg                                 win_emit_reg;
  wire [WIN_ROWS*WIN_COLS*CELL_W-1:0] raw_window;
  wire [WIN_ROWS*WIN_COLS*CELL_W-1:0] vertical;
  wire [WIN_ROWS*WIN_COLS*CELL_W-1:0] window_next;

  // Latch the frame constants
  always @(posedge aclk) begin
    if (!aresetn) begin
      beats_m1_reg        <= {BEAT_W{1'b0}};
      odd_beats_reg       <= 1'b0;
      pairs_m1_reg        <= {PAIR_W{1'b0}};
      height_reg          <= {ROW_W{1'b0}};
      height_p1_reg       <= {ROW_W{1'b0}};
      height_p2_reg       <= {ROW_W{1'b0}};
      eof_row_reg         <= {ROW_W{1'b0}};
      super_reg           <= 1'b0;
      flush_rows_init_reg <= 2'd0;
    end else begin
      beats_m1_reg  <= act_width[X_W-1:2] - 1'b1;
      odd_beats_reg <= act_width[2];
      pairs_m1_reg  <= act_width[X_W-1:3] - 1'b1;
      height_reg    <= act_height;
      height_p1_reg <= act_height + 1'b1;
      height_p2_reg <= act_height + ROW_TWO;
      super_reg     <= act_mode == `DPL_CPD_MODE_SUPER;

      // Superpixel output ends on the last center row that is a multiple of 4,
      // so the flush stops there, after -H mod 4 rows, and never outlasts the
      // frame's last beat
      if (act_mode == `DPL_CPD_MODE_SUPER) begin
        eof_row_reg         <= (act_height - 1'b1) | ROW_PHASE;
        flush_rows_init_reg <= {act_height[1] ^ act_height[0], act_height[0]};
      end else begin
        eof_row_reg         <= act_height + ROW_TWO;
        flush_rows_init_reg <= 2'd3;
      end
    end
  end

  // A row's last beat closes in the first later cycle with space, or with the
  // next row's first beat, which makes no window of its own and was admitted
  // under space_ok. Flush rows follow the frame's last row under space_ok.
  assign flush_take = (flush_rows_reg != 2'd0) && space_ok && !s_valid;
  assign close_take = close_pending_reg && (flush_rows_reg == 2'd0) && space_ok && !s_valid;
  assign beat_take  = s_valid || flush_take;
  assign token_eol  = s_valid ? s_eol : (flush_left_reg == {BEAT_W{1'b0}});

  always @(posedge aclk) begin
    if (!aresetn) begin
      flush_rows_reg    <= 2'd0;
      flush_left_reg    <= {BEAT_W{1'b0}};
      close_pending_reg <= 1'b0;
    end else begin
      if (s_valid && s_eof) begin
        flush_rows_reg <= flush_rows_init_reg;
        flush_left_reg <= beats_m1_reg;
      end else if (flush_take && token_eol) begin
        flush_rows_reg <= flush_rows_reg - 1'b1;
        flush_left_reg <= beats_m1_reg;
      end else if (flush_take) begin
        flush_left_reg <= flush_left_reg - 1'b1;
      end

      if (beat_take || close_take) begin
        close_pending_reg <= beat_take && token_eol;
      end
    end
  end

  // Place the beat in the frame, with the flush rows below the last row
  always @* begin
    if (s_valid && s_sof) begin
      beat_next = {BEAT_W{1'b0}};
      row_next  = {ROW_W{1'b0}};
    end else if (in_eol_reg) begin
      beat_next = {BEAT_W{1'b0}};
      row_next  = in_row_reg + 1'b1;
    end else begin
      beat_next = in_beat_reg + 1'b1;
      row_next  = in_row_reg;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      in_token_reg      <= 1'b0;
      in_beat_token_reg <= 1'b0;
      in_eol_reg        <= 1'b0;
      in_beat_reg       <= {BEAT_W{1'b0}};
      in_row_reg        <= {ROW_W{1'b0}};
    end else begin
      in_token_reg      <= beat_take || close_take;
      in_beat_token_reg <= beat_take;
      if (beat_take) begin
        in_eol_reg  <= token_eol;
        in_beat_reg <= beat_next;
        in_row_reg  <= row_next;
      end
    end
  end

  always @(posedge aclk) begin
    if (beat_take) begin
      in_cells_reg <= s_pixels;
    end
  end

  // Describe the window of the beat. The input row y centers row y - 3, and
  // rows outside the frame take the row four further in.
  wire even = !in_beat_reg[0];
  wire tail = in_eol_reg && odd_beats_reg;
  wire [PAIR_W-1:0] pair = in_beat_reg[BEAT_W-1:1];
  wire row_c0 = in_row_reg == ROW_C0;
  wire row_c1 = in_row_reg == ROW_C0 + 1'b1;
  wire row_c2 = in_row_reg == ROW_C0 + ROW_TWO;
  wire row_last = in_row_reg == height_p2_reg;
  wire row_last1 = in_row_reg == height_p1_reg;
  wire row_last2 = in_row_reg == height_reg;
  wire row_inside = in_row_reg >= ROW_C0;
  wire row_phase = in_row_reg[1:0] == ROW_C0[1:0];
  wire beat_first = in_beat_reg == {BEAT_W{1'b0}};

  always @* begin
    meta_next = {META_W{1'b0}};
    meta_next[M_EMIT] = in_beat_token_reg && row_inside && (!super_reg || row_phase);
    meta_next[M_FIRST] = beat_first;
    meta_next[M_LAST] = in_eol_reg;
    meta_next[M_SOF] = row_c0 && beat_first;
    meta_next[M_EOF] = (in_row_reg == eof_row_reg) && in_eol_reg;
    meta_next[M_ROW+:2] = in_row_reg[1:0] + 2'd1;
    meta_next[M_TOP+0] = row_c0 || row_c1 || row_c2;
    meta_next[M_TOP+1] = row_c0 || row_c1;
    meta_next[M_TOP+2] = row_c0;
    meta_next[M_BOTTOM+0] = row_last;
    meta_next[M_BOTTOM+1] = row_last || row_last1;
    meta_next[M_BOTTOM+2] = row_last || row_last1 || row_last2;
  end

  // Prefetch the next pair on even beats, write the finished pair on odd beats
  always @(posedge aclk) begin
    if (!aresetn) begin
      lb_shift_reg <= 1'b0;
      lb_hold_reg  <= 1'b0;
      lb_tail_reg  <= 1'b0;
      lb_rd_reg    <= 1'b0;
      lb_wr_reg    <= 1'b0;
    end else begin
      lb_shift_reg <= in_token_reg;
      lb_hold_reg  <= in_beat_token_reg && even && !tail;
      lb_tail_reg  <= in_beat_token_reg && tail;
      lb_rd_reg    <= in_beat_token_reg && even && !tail;
      lb_wr_reg    <= in_beat_token_reg && !even;
    end
  end

  always @(posedge aclk) begin
    if (in_token_reg) begin
      lb_meta_reg <= meta_next;
    end
  end

  always @(posedge aclk) begin
    if (in_beat_token_reg) begin
      lb_cells_reg <= in_cells_reg;
      if (!even) begin
        lb_addr_reg <= pair;
      end else if (pair == pairs_m1_reg) begin
        lb_addr_reg <= {LB_ADDR_W{1'b0}};
      end else begin
        lb_addr_reg <= pair + 1'b1;
      end
    end
  end

  dpl_cpd_win_lbuf #(
      .LANES   (LANES),
      .CELL_W  (CELL_W),
      .LB_ROWS (LB_ROWS),
      .WIN_COLS(WIN_COLS),
      .DEPTH   (LB_DEPTH),
      .ADDR_W  (LB_ADDR_W)
  ) u_lbuf (
      .aclk    (aclk),
      .aresetn (aresetn),
      .s_shift (lb_shift_reg),
      .s_hold  (lb_hold_reg),
      .s_tail  (lb_tail_reg),
      .s_rd_en (lb_rd_reg),
      .s_wr_en (lb_wr_reg),
      .s_addr  (lb_addr_reg),
      .s_cells (lb_cells_reg),
      .m_window(raw_window)
  );

  // Shift the beat description with the columns. The beat that reaches the
  // middle column has both neighbors, or needs neither at a border.
  always @(posedge aclk) begin
    if (!aresetn) begin
      win_emit_reg     <= 1'b0;
      col_new_meta_reg <= {META_W{1'b0}};
      col_mid_meta_reg <= {META_W{1'b0}};
    end else begin
      win_emit_reg <= lb_shift_reg && col_new_meta_reg[M_EMIT];
      if (lb_shift_reg) begin
        col_new_meta_reg <= lb_meta_reg;
        col_mid_meta_reg <= col_new_meta_reg;
      end
    end
  end

  // Apply the border rule, rows first: a row or column outside the frame reads
  // the one four further in
  genvar r;
  genvar k;
  generate
    for (r = 0; r < WIN_ROWS; r = r + 1) begin : g_row
      for (k = 0; k < WIN_COLS; k = k + 1) begin : g_col
        if (r < REACH) begin : g_top
          assign vertical[(r*WIN_COLS+k)*CELL_W+:CELL_W] = col_mid_meta_reg[M_TOP+r] ?
              raw_window[((r+PERIOD)*WIN_COLS+k)*CELL_W+:CELL_W] :
              raw_window[(r*WIN_COLS+k)*CELL_W+:CELL_W];
        end else if (r > REACH) begin : g_bottom
          assign vertical[(r*WIN_COLS+k)*CELL_W+:CELL_W] = col_mid_meta_reg[M_BOTTOM+r-REACH-1] ?
              raw_window[((r-PERIOD)*WIN_COLS+k)*CELL_W+:CELL_W] :
              raw_window[(r*WIN_COLS+k)*CELL_W+:CELL_W];
        end else begin : g_center
          assign vertical[(r*WIN_COLS+k)*CELL_W+:CELL_W] =
              raw_window[(r*WIN_COLS+k)*CELL_W+:CELL_W];
        end

        if (k < REACH) begin : g_left
          assign window_next[(r*WIN_COLS+k)*CELL_W+:CELL_W] = col_mid_meta_reg[M_FIRST] ?
              vertical[(r*WIN_COLS+k+PERIOD)*CELL_W+:CELL_W] :
              vertical[(r*WIN_COLS+k)*CELL_W+:CELL_W];
        end else if (k >= REACH + LANES) begin : g_right
          assign window_next[(r*WIN_COLS+k)*CELL_W+:CELL_W] = col_mid_meta_reg[M_LAST] ?
              vertical[(r*WIN_COLS+k-PERIOD)*CELL_W+:CELL_W] :
              vertical[(r*WIN_COLS+k)*CELL_W+:CELL_W];
        end else begin : g_inner
          assign window_next[(r*WIN_COLS+k)*CELL_W+:CELL_W] =
              vertical[(r*WIN_COLS+k)*CELL_W+:CELL_W];
        end
      end
    end
  endgenerate

  // Register the window beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_valid <= 1'b0;
      m_sof   <= 1'b0;
      m_eol   <= 1'b0;
      m_eof   <= 1'b0;
      m_row   <= 2'd0;
    end else begin
      m_valid <= win_emit_reg;
      m_sof   <= win_emit_reg && col_mid_meta_reg[M_SOF];
      m_eol   <= win_emit_reg && col_mid_meta_reg[M_LAST];
      m_eof   <= win_emit_reg && col_mid_meta_reg[M_EOF];
      m_row   <= col_mid_meta_reg[M_ROW+:2];
    end
  end

  always @(posedge aclk) begin
    if (win_emit_reg) begin
      m_window <= window_next;
    end
  end

endmodule
