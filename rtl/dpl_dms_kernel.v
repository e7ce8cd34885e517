// Demosaic kernels and output packing

module dpl_dms_kernel #(
    parameter LANES    = 4,
    parameter PIX_W    = 12,
    parameter CELL_W   = 14,
    parameter INT_W    = 14,
    parameter WIN_ROWS = 3,
    parameter WIN_COLS = 8
) (
    input  wire                                aclk,
    input  wire                                aresetn,
    input  wire                                cfg_super,
    input  wire                                cfg_half,
    input  wire [                         7:0] eff_layout,
    input  wire                                s_valid,
    // The outer window columns serve the 5x5 edge kernel
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [WIN_ROWS*WIN_COLS*CELL_W-1:0] s_window,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                s_row_par,
    input  wire                                s_row_first,
    input  wire                                s_row_last,
    input  wire [                         1:0] s_vsel_top,
    input  wire [                         1:0] s_vsel_bot,
    input  wire [                 2*LANES-1:0] s_hsel_left,
    input  wire [                 2*LANES-1:0] s_hsel_right,
    input  wire                                s_beat_odd,
    input  wire                                s_beat_last,
    input  wire                                s_beat_open,
    output wire                                m_valid,
    output wire                                m_sof,
    output wire                                m_eol,
    output wire                                m_eof,
    output wire [                   LANES-1:0] m_mask,
    output wire [           LANES*4*INT_W-1:0] m_int,
    output wire [                   LANES-1:0] m_sat,
    output wire [                   LANES-1:0] m_pad
);

  // Mirror selects, equal to the window row they pick. A one-pixel real area
  // has no neighbor at odd offsets, which then reads as zero.
  localparam [1:0] SEL_NEXT = 2'd0;
  localparam [1:0] SEL_SELF = 2'd1;
  localparam [1:0] SEL_PREV = 2'd2;
  localparam [1:0] SEL_ZERO = 2'd3;

  // Window rows
  localparam ROW_NEXT = 0;
  localparam ROW_SELF = 1;
  localparam ROW_PREV = 2;

  // Taps of the 3x3 neighborhood, row-major from the top left
  localparam TAPS = 9;
  localparam TAP_CENTER = 4;
  localparam SUM_W = PIX_W + 1;

  // Classes by position against the center pixel
  localparam [1:0] CLS_SELF = 2'd0;
  localparam [1:0] CLS_HORZ = 2'd1;
  localparam [1:0] CLS_VERT = 2'd2;
  localparam [1:0] CLS_DIAG = 2'd3;

  localparam TAP_COLS = LANES + 2;
  localparam SKIP_COLS = (WIN_COLS - TAP_COLS) / 2;
  localparam ROW_W = TAP_COLS * CELL_W;
  localparam HALF_LANES = LANES / 2;
  localparam PIXEL_W = 4 * INT_W;

  function [CELL_W-1:0] pick;
    input [1:0] sel;
    input [CELL_W-1:0] next_cell;
    input [CELL_W-1:0] self_cell;
    input [CELL_W-1:0] prev_cell;
    begin
      case (sel)
        SEL_NEXT: pick = next_cell;
        SEL_SELF: pick = self_cell;
        SEL_PREV: pick = prev_cell;
        SEL_ZERO: pick = {CELL_W{1'b0}};
        default:  pick = {CELL_W{1'b0}};
      endcase
    end
  endfunction

  function [1:0] orientation;
    input [7:0] layout;
    input row_odd;
    input col_odd;
    begin
      case ({
        row_odd, col_odd
      })
        2'b00:   orientation = layout[1:0];
        2'b01:   orientation = layout[3:2];
        2'b10:   orientation = layout[5:4];
        default: orientation = layout[7:6];
      endcase
    end
  endfunction

  wire [            ROW_W-1:0] row_top;
  wire [            ROW_W-1:0] row_mid;
  wire [            ROW_W-1:0] row_bot;
  wire [LANES*TAPS*CELL_W-1:0] taps;

  reg                          tap_valid_reg;
  reg                          tap_row_par_reg;
  reg                          tap_row_first_reg;
  reg                          tap_row_last_reg;
  reg                          tap_beat_odd_reg;
  reg                          tap_beat_last_reg;
  reg                          tap_beat_open_reg;
  reg  [ LANES*TAPS*PIX_W-1:0] tap_val_reg;
  reg  [       LANES*TAPS-1:0] tap_sat_reg;
  reg  [            LANES-1:0] tap_pad_reg;

  reg                          sum_row_first_reg;
  reg                          sum_row_last_reg;
  reg                          sum_beat_last_reg;
  reg                          sum_beat_open_reg;
  reg                          sum_super_reg;
  reg  [      LANES*INT_W-1:0] code_self_reg;
  reg  [      LANES*INT_W-1:0] code_horz_reg;
  reg  [      LANES*INT_W-1:0] code_vert_reg;
  reg  [      LANES*SUM_W-1:0] diag_top_reg;
  reg  [      LANES*SUM_W-1:0] diag_bot_reg;
  reg  [      LANES*PIX_W-1:0] diag_one_reg;
  reg  [            LANES-1:0] sum_sat_reg;
  reg  [            LANES-1:0] sum_pad_reg;
  reg  [                 15:0] cls_reg;

  reg                          emit_reg;
  reg                          load_low_reg;
  reg                          load_high_reg;
  reg                          pack_reg;
  reg                          clear_high_reg;

  reg                          out_valid_reg;
  reg                          out_sof_reg;
  reg                          out_eol_reg;
  reg                          out_eof_reg;
  reg  [            LANES-1:0] out_mask_reg;
  reg  [    LANES*PIXEL_W-1:0] out_int_reg;
  reg  [            LANES-1:0] out_sat_reg;
  reg  [            LANES-1:0] out_pad_reg;

  // Mirror the rows of the six columns a 3x3 kernel reaches
  genvar col;
  generate
    for (col = 0; col < TAP_COLS; col = col + 1) begin : g_col
      localparam WIN_COL = SKIP_COLS + col;
      assign row_top[col*CELL_W+:CELL_W] = pick(
          s_vsel_top,
          s_window[(ROW_NEXT*WIN_COLS+WIN_COL)*CELL_W+:CELL_W],
          s_window[(ROW_SELF*WIN_COLS+WIN_COL)*CELL_W+:CELL_W],
          s_window[(ROW_PREV*WIN_COLS+WIN_COL)*CELL_W+:CELL_W]
      );
      assign row_mid[col*CELL_W+:CELL_W] = s_window[(ROW_SELF*WIN_COLS+WIN_COL)*CELL_W+:CELL_W];
      assign row_bot[col*CELL_W+:CELL_W] = pick(
          s_vsel_bot,
          s_window[(ROW_NEXT*WIN_COLS+WIN_COL)*CELL_W+:CELL_W],
          s_window[(ROW_SELF*WIN_COLS+WIN_COL)*CELL_W+:CELL_W],
          s_window[(ROW_PREV*WIN_COLS+WIN_COL)*CELL_W+:CELL_W]
      );
    end
  endgenerate

  // Mirror the columns of every lane
  genvar lane;
  genvar tap_row;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_tap
      for (tap_row = 0; tap_row < 3; tap_row = tap_row + 1) begin : g_tap_row
        wire [3*CELL_W-1:0] cells;
        assign cells = (tap_row == 0) ? row_top[lane*CELL_W+:3*CELL_W] :
            (tap_row == 1) ? row_mid[lane*CELL_W+:3*CELL_W] :
            row_bot[lane*CELL_W+:3*CELL_W];
        assign taps[(lane*TAPS+3*tap_row)*CELL_W+:CELL_W] = pick(
            s_hsel_left[2*lane+:2], cells[2*CELL_W+:CELL_W], cells[CELL_W+:CELL_W], cells[0+:CELL_W]
        );
        assign taps[(lane*TAPS+3*tap_row+1)*CELL_W+:CELL_W] = cells[CELL_W+:CELL_W];
        assign taps[(lane*TAPS+3*tap_row+2)*CELL_W+:CELL_W] = pick(
            s_hsel_right[2*lane+:2],
            cells[2*CELL_W+:CELL_W],
            cells[CELL_W+:CELL_W],
            cells[0+:CELL_W]
        );
      end
    end
  endgenerate

  // Register the taps every cycle, so the wide stages carry no load enable
  always @(posedge aclk) begin
    if (!aresetn) begin
      tap_valid_reg <= 1'b0;
    end else begin
      tap_valid_reg <= s_valid;
    end
  end

  always @(posedge aclk) begin : p_taps
    integer l;
    integer t;
    tap_row_par_reg   <= s_row_par;
    tap_row_first_reg <= s_row_first;
    tap_row_last_reg  <= s_row_last;
    tap_beat_odd_reg  <= s_beat_odd;
    tap_beat_last_reg <= s_beat_last;
    tap_beat_open_reg <= s_beat_open;
    for (l = 0; l < LANES; l = l + 1) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        tap_val_reg[(l*TAPS+t)*PIX_W+:PIX_W] <= taps[(l*TAPS+t)*CELL_W+:PIX_W];
        tap_sat_reg[l*TAPS+t] <= taps[(l*TAPS+t)*CELL_W+PIX_W];
      end
      tap_pad_reg[l] <= taps[(l*TAPS+TAP_CENTER)*CELL_W+PIX_W+1];
    end
  end

  // Pair sums and superpixel picks
  reg [LANES*INT_W-1:0] code_self_next;
  reg [LANES*INT_W-1:0] code_horz_next;
  reg [LANES*INT_W-1:0] code_vert_next;
  reg [LANES*SUM_W-1:0] diag_top_next;
  reg [LANES*SUM_W-1:0] diag_bot_next;
  reg [LANES*PIX_W-1:0] diag_one_next;
  reg [      LANES-1:0] sum_sat_next;
  reg [           15:0] cls_next;
  reg [      PIX_W-1:0] v              [0:TAPS-1];
  reg [       TAPS-1:0] s;
  reg                   right;
  reg                   down;
  reg [      PIX_W-1:0] horz_one;
  reg [      PIX_W-1:0] vert_one;
  reg [      PIX_W-1:0] diag_one;
  reg                   sat_one;
  reg [            1:0] ori_self;
  reg [            1:0] ori_horz;
  reg [            1:0] ori_vert;

  always @* begin : p_sums
    integer l;
    integer t;
    integer parity;
    integer o;
    for (l = 0; l < LANES; l = l + 1) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        v[t] = tap_val_reg[(l*TAPS+t)*PIX_W+:PIX_W];
        s[t] = tap_sat_reg[l*TAPS+t];
      end

      // Pick the other pixels of the 2x2 block
      right = (l % 2) == 0;
      down = !tap_row_par_reg;
      horz_one = right ? v[5] : v[3];
      vert_one = down ? v[7] : v[1];
      diag_one = down ? (right ? v[8] : v[6]) : (right ? v[2] : v[0]);
      sat_one = s[TAP_CENTER] | (right ? s[5] : s[3]) | (down ? s[7] : s[1]) |
          (down ? (right ? s[8] : s[6]) : (right ? s[2] : s[0]));

      code_self_next[l*INT_W+:INT_W] = {v[TAP_CENTER], 2'b00};
      if (cfg_super) begin
        code_horz_next[l*INT_W+:INT_W] = {horz_one, 2'b00};
        code_vert_next[l*INT_W+:INT_W] = {vert_one, 2'b00};
        sum_sat_next[l] = sat_one;
      end else begin
        code_horz_next[l*INT_W+:INT_W] = {{1'b0, v[3]} + {1'b0, v[5]}, 1'b0};
        code_vert_next[l*INT_W+:INT_W] = {{1'b0, v[1]} + {1'b0, v[7]}, 1'b0};
        sum_sat_next[l] = |s;
      end
      diag_top_next[l*SUM_W+:SUM_W] = {1'b0, v[0]} + {1'b0, v[2]};
      diag_bot_next[l*SUM_W+:SUM_W] = {1'b0, v[6]} + {1'b0, v[8]};
      diag_one_next[l*PIX_W+:PIX_W] = diag_one;
    end

    // Map each orientation to the class that samples it, per lane parity
    for (parity = 0; parity < 2; parity = parity + 1) begin
      ori_self = orientation(eff_layout, tap_row_par_reg, parity[0]);
      ori_horz = orientation(eff_layout, tap_row_par_reg, !parity[0]);
      ori_vert = orientation(eff_layout, !tap_row_par_reg, parity[0]);
      for (o = 0; o < 4; o = o + 1) begin
        if (ori_self == o[1:0]) cls_next[2*(4*parity+o)+:2] = CLS_SELF;
        else if (ori_horz == o[1:0]) cls_next[2*(4*parity+o)+:2] = CLS_HORZ;
        else if (ori_vert == o[1:0]) cls_next[2*(4*parity+o)+:2] = CLS_VERT;
        else cls_next[2*(4*parity+o)+:2] = CLS_DIAG;
      end
    end
  end

  always @(posedge aclk) begin
    sum_row_first_reg <= tap_row_first_reg;
    sum_row_last_reg  <= tap_row_last_reg;
    sum_beat_last_reg <= tap_beat_last_reg;
    sum_beat_open_reg <= tap_beat_open_reg;
    sum_super_reg     <= cfg_super;
    sum_pad_reg       <= tap_pad_reg;
    sum_sat_reg       <= sum_sat_next;
    code_self_reg     <= code_self_next;
    code_horz_reg     <= code_horz_next;
    code_vert_reg     <= code_vert_next;
    diag_top_reg      <= diag_top_next;
    diag_bot_reg      <= diag_bot_next;
    diag_one_reg      <= diag_one_next;
    cls_reg           <= cls_next;
  end

  // Finish the diagonal class and place each orientation
  reg [  INT_W-1:0] code_diag;
  reg [  INT_W-1:0] code;
  reg [PIXEL_W-1:0] pixel     [0:LANES-1];

  always @* begin : p_place
    integer l;
    integer o;
    for (l = 0; l < LANES; l = l + 1) begin
      if (sum_super_reg) begin
        code_diag = {diag_one_reg[l*PIX_W+:PIX_W], 2'b00};
      end else begin
        code_diag = {1'b0, diag_top_reg[l*SUM_W+:SUM_W]} + {1'b0, diag_bot_reg[l*SUM_W+:SUM_W]};
      end
      for (o = 0; o < 4; o = o + 1) begin
        case (cls_reg[2*(4*(l%2)+o)+:2])
          CLS_SELF: code = code_self_reg[l*INT_W+:INT_W];
          CLS_HORZ: code = code_horz_reg[l*INT_W+:INT_W];
          CLS_VERT: code = code_vert_reg[l*INT_W+:INT_W];
          default:  code = code_diag;
        endcase
        pixel[l][o*INT_W+:INT_W] = sum_pad_reg[l] ? {INT_W{1'b0}} : code;
      end
    end
  end

  // Decode the output loads a stage early, because they fan out to every lane
  always @(posedge aclk) begin
    if (!aresetn) begin
      emit_reg       <= 1'b0;
      load_low_reg   <= 1'b0;
      load_high_reg  <= 1'b0;
      pack_reg       <= 1'b0;
      clear_high_reg <= 1'b0;
    end else begin
      emit_reg       <= tap_valid_reg && (!cfg_half || tap_beat_odd_reg || tap_beat_last_reg);
      load_low_reg   <= tap_valid_reg && !(cfg_half && tap_beat_odd_reg);
      load_high_reg  <= tap_valid_reg;
      pack_reg       <= cfg_half;
      clear_high_reg <= cfg_half && !tap_beat_odd_reg;
    end
  end

  // Emit every beat, or one beat per two in half resolution
  always @(posedge aclk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
      out_sof_reg   <= 1'b0;
      out_eol_reg   <= 1'b0;
      out_eof_reg   <= 1'b0;
    end else begin
      out_valid_reg <= emit_reg;
      out_sof_reg   <= emit_reg && sum_row_first_reg && sum_beat_open_reg;
      out_eol_reg   <= emit_reg && sum_beat_last_reg;
      out_eof_reg   <= emit_reg && sum_beat_last_reg && sum_row_last_reg;
    end
  end

  // Half resolution packs the even lanes, low half first. An even beat clears
  // the high half, because it ends an odd-beat line alone.
  wire [LANES-1:0] sat_real = sum_sat_reg & ~sum_pad_reg;

  always @(posedge aclk) begin : p_out
    integer l;
    for (l = 0; l < HALF_LANES; l = l + 1) begin
      if (load_low_reg) begin
        out_int_reg[l*PIXEL_W+:PIXEL_W] <= pack_reg ? pixel[2*l] : pixel[l];
        out_sat_reg[l] <= pack_reg ? sat_real[2*l] : sat_real[l];
        out_pad_reg[l] <= pack_reg ? sum_pad_reg[2*l] : sum_pad_reg[l];
      end
      if (load_high_reg) begin
        if (clear_high_reg) begin
          out_int_reg[(l+HALF_LANES)*PIXEL_W+:PIXEL_W] <= {PIXEL_W{1'b0}};
          out_sat_reg[l+HALF_LANES] <= 1'b0;
          out_pad_reg[l+HALF_LANES] <= 1'b0;
        end else begin
          out_int_reg[(l+HALF_LANES)*PIXEL_W+:PIXEL_W] <=
              pack_reg ? pixel[2*l] : pixel[l+HALF_LANES];
          out_sat_reg[l+HALF_LANES] <= pack_reg ? sat_real[2*l] : sat_real[l+HALF_LANES];
          out_pad_reg[l+HALF_LANES] <= pack_reg ? sum_pad_reg[2*l] : sum_pad_reg[l+HALF_LANES];
        end
      end
    end
    if (load_high_reg) begin
      out_mask_reg <= clear_high_reg ? {{HALF_LANES{1'b0}}, {HALF_LANES{1'b1}}} : {LANES{1'b1}};
    end
  end

  assign m_valid = out_valid_reg;
  assign m_sof   = out_sof_reg;
  assign m_eol   = out_eol_reg;
  assign m_eof   = out_eof_reg;
  assign m_mask  = out_mask_reg;
  assign m_int   = out_int_reg;
  assign m_sat   = out_sat_reg;
  assign m_pad   = out_pad_reg;

endmodule
