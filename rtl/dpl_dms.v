// Demosaic

`include "dpl_defs.vh"

module dpl_dms (
    input  wire                               aclk,
    input  wire                               aresetn,
    input  wire [               `DPL_X_W-1:0] act_width,
    input  wire [               `DPL_Y_W-1:0] act_height,
    input  wire [               `DPL_X_W-1:0] act_x0,
    input  wire [               `DPL_Y_W-2:0] act_y0,
    input  wire [                        1:0] act_dms,
    input  wire                               act_half,
    input  wire [                        7:0] act_dms_ratio,
    input  wire [                        7:0] eff_layout,
    input  wire                               space_ok,
    input  wire                               s_valid,
    input  wire                               s_sof,
    input  wire                               s_eol,
    input  wire                               s_eof,
    input  wire [  `DPL_LANES*`DPL_PIX_W-1:0] s_data,
    input  wire [             `DPL_LANES-1:0] s_sat,
    input  wire [             `DPL_LANES-1:0] s_pad,
    output wire                               m_valid,
    output wire                               m_sof,
    output wire                               m_eol,
    output wire                               m_eof,
    output wire [             `DPL_LANES-1:0] m_mask,
    output wire [`DPL_LANES*4*`DPL_INT_W-1:0] m_int,
    output wire [             `DPL_LANES-1:0] m_sat,
    output wire [             `DPL_LANES-1:0] m_pad
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;
  localparam INT_W = `DPL_INT_W;
  localparam X_W = `DPL_X_W;
  localparam ROW_W = `DPL_Y_W;

  // Pixel cell: value, saturated, pad
  localparam CELL_W = PIX_W + 2;

  // Line buffers: the specification's widest line, two beats to a word
  localparam MAX_WIDTH = 5376;
  localparam LB_ROWS = 4;
  localparam LB_DEPTH = MAX_WIDTH / (2 * LANES);
  localparam LB_ADDR_W = $clog2(LB_DEPTH);
  localparam BEAT_W = X_W - 2;
  localparam PAIR_W = BEAT_W - 1;

  // Window: the input row and four stored rows, eight columns. Bilinear and
  // superpixel read the newest three rows.
  localparam WIN_ROWS = LB_ROWS + 1;
  localparam WIN_COLS = 8;
  localparam BIL_ROWS = 3;

  // Mirror selects of the 3x3 kernels
  localparam [1:0] SEL_NEXT = 2'd0;
  localparam [1:0] SEL_PREV = 2'd2;
  localparam [1:0] SEL_ZERO = 2'd3;

  // Mirror selects of the edge kernel, for offsets -2, -1, +1 and +2
  localparam [1:0] EDGE_NORM = 2'd0;
  localparam [1:0] EDGE_SELF = 2'd1;
  localparam [1:0] EDGE_FAR = 2'd2;
  localparam [1:0] EDGE_ZERO = 2'd3;

  // Flush states
  localparam [1:0] ST_STREAM = 2'd0;
  localparam [1:0] ST_FLUSH_ROW = 2'd1;
  localparam [1:0] ST_FLUSH_LAST = 2'd2;

  // Beat description carried beside its column
  localparam M_ROW_OK = 0;
  localparam M_ROW_PAR = 1;
  localparam M_ROW_FIRST = 2;
  localparam M_ROW_LAST = 3;
  localparam M_VSEL_TOP = 4;
  localparam M_VSEL_BOT = 6;
  localparam M_BEAT_ODD = 8;
  localparam M_BEAT_LAST = 9;
  localparam M_BEAT_OPEN = 10;
  localparam M_HSEL_LEFT = 11;
  localparam M_HSEL_RIGHT = M_HSEL_LEFT + 2 * LANES;
  localparam M_EDGE_VSEL = M_HSEL_RIGHT + 2 * LANES;
  localparam M_EDGE_HSEL = M_EDGE_VSEL + 8;
  localparam META_W = M_EDGE_HSEL + 8 * LANES;

  // Frame constants
  reg  [                  BEAT_W-1:0] beats_m1_reg;
  reg                                 odd_beats_reg;
  reg  [                  PAIR_W-1:0] pairs_m1_reg;
  reg  [                     X_W-1:0] real_w_m1_reg;
  reg  [                     X_W-1:0] real_w_m2_reg;
  reg  [                   ROW_W-1:0] real_h_reg;
  reg  [                   ROW_W-1:0] real_h_p1_reg;
  reg  [                   ROW_W-1:0] height_reg;
  reg  [                   ROW_W-1:0] last_row_reg;
  reg                                 super_reg;
  reg                                 edge_reg;
  reg  [                         7:0] ratio_reg;
  reg                                 half_reg;
  reg                                 short_flush_reg;

  // Flush
  reg  [                         1:0] state_reg;
  reg  [                         1:0] state_next;
  reg  [                  BEAT_W-1:0] flush_left_reg;
  reg  [                  BEAT_W-1:0] flush_left_next;
  reg                                 flush_more_reg;
  reg                                 flush_more_next;
  wire                                flush_take;
  wire                                flush_eol;
  wire                                take;

  // Input stage
  reg                                 in_valid_reg;
  reg                                 in_eol_reg;
  reg  [                  BEAT_W-1:0] in_beat_reg;
  reg  [                   ROW_W-1:0] in_row_reg;
  reg  [            LANES*CELL_W-1:0] in_cells_reg;
  reg  [                  BEAT_W-1:0] beat_next;
  reg  [                   ROW_W-1:0] row_next;
  reg  [            LANES*CELL_W-1:0] cells_next;

  // Line buffer stage
  reg                                 lb_valid_reg;
  reg                                 lb_even_reg;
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
  reg                                 win_push_reg;
  wire                                win_valid;
  wire                                edge_valid;
  wire [WIN_ROWS*WIN_COLS*CELL_W-1:0] window;

  // Kernel outputs
  wire                                bil_valid;
  wire                                bil_sof;
  wire                                bil_eol;
  wire                                bil_eof;
  wire [                   LANES-1:0] bil_mask;
  wire [           LANES*4*INT_W-1:0] bil_int;
  wire [                   LANES-1:0] bil_sat;
  wire [                   LANES-1:0] bil_pad;
  wire                                edge_out_valid;
  wire                                edge_sof;
  wire                                edge_eol;
  wire                                edge_eof;
  wire [           LANES*4*INT_W-1:0] edge_int;
  wire [                   LANES-1:0] edge_sat;
  wire [                   LANES-1:0] edge_pad;

  // Latch the frame constants
  always @(posedge aclk) begin
    if (!aresetn) begin
      beats_m1_reg    <= {BEAT_W{1'b0}};
      odd_beats_reg   <= 1'b0;
      pairs_m1_reg    <= {PAIR_W{1'b0}};
      real_w_m1_reg   <= {X_W{1'b0}};
      real_w_m2_reg   <= {X_W{1'b0}};
      real_h_reg      <= {ROW_W{1'b0}};
      real_h_p1_reg   <= {ROW_W{1'b0}};
      height_reg      <= {ROW_W{1'b0}};
      last_row_reg    <= {ROW_W{1'b0}};
      super_reg       <= 1'b0;
      edge_reg        <= 1'b0;
      ratio_reg       <= 8'd0;
      half_reg        <= 1'b0;
      short_flush_reg <= 1'b0;
    end else begin
      beats_m1_reg    <= act_width[X_W-1:2] - 1'b1;
      odd_beats_reg   <= act_width[2];
      pairs_m1_reg    <= act_width[X_W-1:3] - 1'b1;
      real_w_m1_reg   <= act_width - act_x0 - 1'b1;
      real_w_m2_reg   <= act_width - act_x0 - {{(X_W - 2) {1'b0}}, 2'd2};
      real_h_reg      <= act_height - {1'b0, act_y0};
      real_h_p1_reg   <= act_height - {1'b0, act_y0} + 1'b1;
      height_reg      <= act_height;
      super_reg       <= act_dms == `DPL_DMS_SUPER;
      edge_reg        <= act_dms == `DPL_DMS_EDGE;
      ratio_reg       <= act_dms_ratio;
      half_reg        <= act_half;
      short_flush_reg <= act_half && !act_height[0];

      // Half resolution ends on the last even center row, and edge mode a line late
      if (act_half && !act_height[0]) begin
        last_row_reg <= act_height - 1'b1;
      end else if (act_dms == `DPL_DMS_EDGE) begin
        last_row_reg <= act_height + 1'b1;
      end else begin
        last_row_reg <= act_height;
      end
    end
  end

  // Flush one row after the frame, two in edge mode, then one beat to close the
  // last window. In half resolution with an even height the flush row has no
  // output, so only the closing beat is sent, and the flush never outlasts the
  // frame's last output.
  assign flush_take = (state_reg != ST_STREAM) && space_ok && !s_valid;
  assign flush_eol = (state_reg == ST_FLUSH_ROW) && (flush_left_reg == {BEAT_W{1'b0}});
  assign take = s_valid || flush_take;

  always @* begin
    state_next = state_reg;
    flush_left_next = flush_left_reg;
    flush_more_next = flush_more_reg;
    case (state_reg)
      ST_STREAM: begin
        if (s_valid && s_eof && short_flush_reg) begin
          state_next = ST_FLUSH_LAST;
        end else if (s_valid && s_eof) begin
          state_next = ST_FLUSH_ROW;
          flush_left_next = beats_m1_reg;
          flush_more_next = edge_reg;
        end
      end
      ST_FLUSH_ROW: begin
        if (flush_take) begin
          if (flush_eol && flush_more_reg) begin
            flush_left_next = beats_m1_reg;
            flush_more_next = 1'b0;
          end else if (flush_eol) begin
            state_next = ST_FLUSH_LAST;
          end else begin
            flush_left_next = flush_left_reg - 1'b1;
          end
        end
      end
      ST_FLUSH_LAST: begin
        if (flush_take) begin
          state_next = ST_STREAM;
        end
      end
      default: begin
        state_next = ST_STREAM;
      end
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      state_reg      <= ST_STREAM;
      flush_left_reg <= {BEAT_W{1'b0}};
      flush_more_reg <= 1'b0;
    end else begin
      state_reg      <= state_next;
      flush_left_reg <= flush_left_next;
      flush_more_reg <= flush_more_next;
    end
  end

  // Place the beat in the frame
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

  // Zero pad pixels, which never count as saturated
  always @* begin : p_cells
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!s_valid || s_pad[lane]) begin
        cells_next[lane*CELL_W+:CELL_W] = {1'b1, 1'b0, {PIX_W{1'b0}}};
      end else begin
        cells_next[lane*CELL_W+:CELL_W] = {1'b0, s_sat[lane], s_data[lane*PIX_W+:PIX_W]};
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      in_valid_reg <= 1'b0;
      in_eol_reg   <= 1'b0;
      in_beat_reg  <= {BEAT_W{1'b0}};
      in_row_reg   <= {ROW_W{1'b0}};
    end else begin
      in_valid_reg <= take;
      if (take) begin
        in_eol_reg  <= s_valid ? s_eol : flush_eol;
        in_beat_reg <= beat_next;
        in_row_reg  <= row_next;
      end
    end
  end

  always @(posedge aclk) begin
    if (take) begin
      in_cells_reg <= cells_next;
    end
  end

  // Describe the center row and the mirror at each border. Rows count the
  // input, and the window centers one line behind it, or two in edge mode.
  wire even = !in_beat_reg[0];
  wire tail = in_eol_reg && odd_beats_reg;
  wire [PAIR_W-1:0] pair = in_beat_reg[BEAT_W-1:1];
  wire row_first = in_row_reg == {{(ROW_W - 1) {1'b0}}, 1'b1};
  wire row_end = in_row_reg == real_h_reg;
  wire row_one = real_h_reg == {{(ROW_W - 1) {1'b0}}, 1'b1};
  wire beat_first = in_beat_reg == {BEAT_W{1'b0}};
  wire beat_second = in_beat_reg == {{(BEAT_W - 1) {1'b0}}, 1'b1};
  wire beat_edge = in_beat_reg == real_w_m1_reg[X_W-1:2];
  wire col_one = real_w_m1_reg == {X_W{1'b0}};

  // Edge mode borders, with c the center row and n the real height
  wire row_two = real_h_reg == {{(ROW_W - 2) {1'b0}}, 2'd2};
  wire              edge_row_ok = (in_row_reg[ROW_W-1:1] != {(ROW_W - 1) {1'b0}}) &&
      (in_row_reg <= last_row_reg);
  wire edge_first = in_row_reg == {{(ROW_W - 2) {1'b0}}, 2'd2};
  wire edge_second = in_row_reg == {{(ROW_W - 2) {1'b0}}, 2'd3};
  wire edge_end = in_row_reg == real_h_p1_reg;
  wire edge_before_end = in_row_reg == real_h_reg;
  wire col_two = real_w_m1_reg == {{(X_W - 1) {1'b0}}, 1'b1};
  wire beat_before_edge = in_beat_reg == real_w_m2_reg[X_W-1:2];
  reg [1:0] edge_sel_up2;
  reg [1:0] edge_sel_up1;
  reg [1:0] edge_sel_down1;
  reg [1:0] edge_sel_down2;
  reg [8*LANES-1:0] edge_hsel;

  always @* begin : p_edge_sel
    integer lane;
    reg at_first;
    reg at_second;
    reg at_end;
    reg at_before_end;

    // Rows: c = 0 and 1 at the top, n - 2 and n - 1 at the bottom
    edge_sel_up2 = edge_first ? (row_one || row_two ? EDGE_SELF : EDGE_FAR) :
        edge_second ? EDGE_SELF : EDGE_NORM;
    edge_sel_up1 = edge_first ? (row_one ? EDGE_ZERO : EDGE_FAR) : EDGE_NORM;
    edge_sel_down1 = edge_end ? (row_one ? EDGE_ZERO : EDGE_FAR) : EDGE_NORM;
    edge_sel_down2 = edge_end ? (row_one || row_two ? EDGE_SELF : EDGE_FAR) :
        edge_before_end ? EDGE_SELF : EDGE_NORM;

    // Columns: the same rule for each lane's x against 0, 1, n - 2 and n - 1
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      at_first = beat_first && lane == 0;
      at_second = beat_first && lane == 1;
      at_end = beat_edge && real_w_m1_reg[1:0] == lane[1:0];
      at_before_end = !col_one && beat_before_edge && real_w_m2_reg[1:0] == lane[1:0];
      edge_hsel[8*lane+:2] = at_first ? (col_one || col_two ? EDGE_SELF : EDGE_FAR) :
          at_second ? EDGE_SELF : EDGE_NORM;
      edge_hsel[8*lane+2+:2] = at_first ? (col_one ? EDGE_ZERO : EDGE_FAR) : EDGE_NORM;
      edge_hsel[8*lane+4+:2] = at_end ? (col_one ? EDGE_ZERO : EDGE_FAR) : EDGE_NORM;
      edge_hsel[8*lane+6+:2] = at_end ? (col_one || col_two ? EDGE_SELF : EDGE_FAR) :
          at_before_end ? EDGE_SELF : EDGE_NORM;
    end
  end

  always @* begin : p_meta
    integer lane;
    meta_next = {META_W{1'b0}};
    if (edge_reg) begin
      meta_next[M_ROW_OK] = edge_row_ok;
      meta_next[M_ROW_PAR] = in_row_reg[0];
      meta_next[M_ROW_FIRST] = edge_first;
    end else begin
      meta_next[M_ROW_OK] = (in_row_reg != {ROW_W{1'b0}}) && (in_row_reg <= height_reg) &&
          (!half_reg || in_row_reg[0]);
      meta_next[M_ROW_PAR] = !in_row_reg[0];
      meta_next[M_ROW_FIRST] = row_first;
    end
    meta_next[M_ROW_LAST] = in_row_reg == last_row_reg;
    meta_next[M_VSEL_TOP+:2] = row_one ? SEL_ZERO : row_first ? SEL_NEXT : SEL_PREV;
    meta_next[M_VSEL_BOT+:2] = row_one ? SEL_ZERO : row_end ? SEL_PREV : SEL_NEXT;
    meta_next[M_BEAT_ODD] = in_beat_reg[0];
    meta_next[M_BEAT_LAST] = in_eol_reg;
    meta_next[M_BEAT_OPEN] = half_reg ? beat_second : beat_first;
    meta_next[M_EDGE_VSEL+:8] = {edge_sel_down2, edge_sel_down1, edge_sel_up1, edge_sel_up2};
    meta_next[M_EDGE_HSEL+:8*LANES] = edge_hsel;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (col_one) begin
        meta_next[M_HSEL_LEFT+2*lane+:2]  = SEL_ZERO;
        meta_next[M_HSEL_RIGHT+2*lane+:2] = SEL_ZERO;
      end else begin
        meta_next[M_HSEL_LEFT+2*lane+:2] = (beat_first && lane == 0) ? SEL_NEXT : SEL_PREV;
        meta_next[M_HSEL_RIGHT+2*lane+:2] =
            (beat_edge && real_w_m1_reg[1:0] == lane[1:0]) ? SEL_PREV : SEL_NEXT;
      end
    end
  end

  // Read the next pair on even beats, write the finished pair on odd beats
  always @(posedge aclk) begin
    if (!aresetn) begin
      lb_valid_reg <= 1'b0;
      lb_rd_reg    <= 1'b0;
      lb_wr_reg    <= 1'b0;
    end else begin
      lb_valid_reg <= in_valid_reg;
      lb_rd_reg    <= in_valid_reg && even && !tail;
      lb_wr_reg    <= in_valid_reg && !even;
    end
  end

  always @(posedge aclk) begin
    if (in_valid_reg) begin
      lb_even_reg  <= even;
      lb_tail_reg  <= tail;
      lb_cells_reg <= in_cells_reg;
      lb_meta_reg  <= meta_next;
      if (!even) begin
        lb_addr_reg <= pair;
      end else if (pair == pairs_m1_reg) begin
        lb_addr_reg <= {LB_ADDR_W{1'b0}};
      end else begin
        lb_addr_reg <= pair + 1'b1;
      end
    end
  end

  dpl_dms_lbuf #(
      .LANES   (LANES),
      .CELL_W  (CELL_W),
      .LB_ROWS (LB_ROWS),
      .WIN_ROWS(WIN_ROWS),
      .WIN_COLS(WIN_COLS),
      .DEPTH   (LB_DEPTH),
      .ADDR_W  (LB_ADDR_W)
  ) u_lbuf (
      .aclk    (aclk),
      .aresetn (aresetn),
      .s_valid (lb_valid_reg),
      .s_even  (lb_even_reg),
      .s_tail  (lb_tail_reg),
      .s_rd_en (lb_rd_reg),
      .s_wr_en (lb_wr_reg),
      .s_addr  (lb_addr_reg),
      .s_cells (lb_cells_reg),
      .m_window(window)
  );

  // Shift the beat description with the window columns
  always @(posedge aclk) begin
    if (!aresetn) begin
      win_push_reg     <= 1'b0;
      col_new_meta_reg <= {META_W{1'b0}};
      col_mid_meta_reg <= {META_W{1'b0}};
    end else begin
      win_push_reg <= lb_valid_reg;
      if (lb_valid_reg) begin
        col_new_meta_reg <= lb_meta_reg;
        col_mid_meta_reg <= col_new_meta_reg;
      end
    end
  end

  // Run one kernel a frame
  assign win_valid  = win_push_reg && col_mid_meta_reg[M_ROW_OK] && !edge_reg;
  assign edge_valid = win_push_reg && col_mid_meta_reg[M_ROW_OK] && edge_reg;

  dpl_dms_kernel #(
      .LANES   (LANES),
      .PIX_W   (PIX_W),
      .CELL_W  (CELL_W),
      .INT_W   (INT_W),
      .WIN_ROWS(BIL_ROWS),
      .WIN_COLS(WIN_COLS)
  ) u_kernel (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .cfg_super   (super_reg),
      .cfg_half    (half_reg),
      .eff_layout  (eff_layout),
      .s_valid     (win_valid),
      .s_window    (window[0+:BIL_ROWS*WIN_COLS*CELL_W]),
      .s_row_par   (col_mid_meta_reg[M_ROW_PAR]),
      .s_row_first (col_mid_meta_reg[M_ROW_FIRST]),
      .s_row_last  (col_mid_meta_reg[M_ROW_LAST]),
      .s_vsel_top  (col_mid_meta_reg[M_VSEL_TOP+:2]),
      .s_vsel_bot  (col_mid_meta_reg[M_VSEL_BOT+:2]),
      .s_hsel_left (col_mid_meta_reg[M_HSEL_LEFT+:2*LANES]),
      .s_hsel_right(col_mid_meta_reg[M_HSEL_RIGHT+:2*LANES]),
      .s_beat_odd  (col_mid_meta_reg[M_BEAT_ODD]),
      .s_beat_last (col_mid_meta_reg[M_BEAT_LAST]),
      .s_beat_open (col_mid_meta_reg[M_BEAT_OPEN]),
      .m_valid     (bil_valid),
      .m_sof       (bil_sof),
      .m_eol       (bil_eol),
      .m_eof       (bil_eof),
      .m_mask      (bil_mask),
      .m_int       (bil_int),
      .m_sat       (bil_sat),
      .m_pad       (bil_pad)
  );

  dpl_dms_edge #(
      .LANES   (LANES),
      .PIX_W   (PIX_W),
      .CELL_W  (CELL_W),
      .INT_W   (INT_W),
      .WIN_ROWS(WIN_ROWS),
      .WIN_COLS(WIN_COLS)
  ) u_edge (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .cfg_ratio   (ratio_reg),
      .eff_layout  (eff_layout),
      .s_valid     (edge_valid),
      .s_window    (window),
      .s_row_par   (col_mid_meta_reg[M_ROW_PAR]),
      .s_row_first (col_mid_meta_reg[M_ROW_FIRST]),
      .s_row_last  (col_mid_meta_reg[M_ROW_LAST]),
      .s_vsel      (col_mid_meta_reg[M_EDGE_VSEL+:8]),
      .s_hsel      (col_mid_meta_reg[M_EDGE_HSEL+:8*LANES]),
      .s_beat_first(col_mid_meta_reg[M_BEAT_OPEN]),
      .s_beat_last (col_mid_meta_reg[M_BEAT_LAST]),
      .m_valid     (edge_out_valid),
      .m_sof       (edge_sof),
      .m_eol       (edge_eol),
      .m_eof       (edge_eof),
      .m_int       (edge_int),
      .m_sat       (edge_sat),
      .m_pad       (edge_pad)
  );

  // Output of the kernel that runs the frame. The mode changes only between
  // frames, after the frame barrier has emptied both kernels.
  assign m_valid = edge_reg ? edge_out_valid : bil_valid;
  assign m_sof   = edge_reg ? edge_sof : bil_sof;
  assign m_eol   = edge_reg ? edge_eol : bil_eol;
  assign m_eof   = edge_reg ? edge_eof : bil_eof;
  assign m_mask  = edge_reg ? {LANES{1'b1}} : bil_mask;
  assign m_int   = edge_reg ? edge_int : bil_int;
  assign m_sat   = edge_reg ? edge_sat : bil_sat;
  assign m_pad   = edge_reg ? edge_pad : bil_pad;

endmodule
