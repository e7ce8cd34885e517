// Demosaic edge-directed kernel

module dpl_dms_edge #(
    parameter LANES    = 4,
    parameter PIX_W    = 12,
    parameter CELL_W   = 14,
    parameter INT_W    = 14,
    parameter WIN_ROWS = 5,
    parameter WIN_COLS = 8
) (
    input  wire                                aclk,
    input  wire                                aresetn,
    input  wire [                         7:0] cfg_ratio,
    input  wire [                         7:0] eff_layout,
    input  wire                                s_valid,
    input  wire [WIN_ROWS*WIN_COLS*CELL_W-1:0] s_window,
    input  wire                                s_row_par,
    input  wire                                s_row_first,
    input  wire                                s_row_last,
    input  wire [                         7:0] s_vsel,
    input  wire [                 8*LANES-1:0] s_hsel,
    input  wire                                s_beat_first,
    input  wire                                s_beat_last,
    output wire                                m_valid,
    output wire                                m_sof,
    output wire                                m_eol,
    output wire                                m_eof,
    output wire [           LANES*4*INT_W-1:0] m_int,
    output wire [                   LANES-1:0] m_sat,
    output wire [                   LANES-1:0] m_pad
);

  // Window reach and taps of the 5x5 neighborhood, row-major from the top left
  localparam RADIUS = 2;
  localparam SPAN = 2 * RADIUS + 1;
  localparam TAPS = SPAN * SPAN;
  localparam ROW_W = WIN_COLS * CELL_W;
  localparam PIXEL_W = 4 * INT_W;

  // Mirror selects for the offsets -2, -1, +1 and +2 of each axis
  localparam [1:0] SEL_NORM = 2'd0;
  localparam [1:0] SEL_SELF = 2'd1;
  localparam [1:0] SEL_FAR = 2'd2;
  localparam [1:0] SEL_ZERO = 2'd3;

  // Named taps: N and S are rows -1 and +1, W and E columns -1 and +1
  localparam T_N2W1 = 1;
  localparam T_N2 = 2;
  localparam T_N2E1 = 3;
  localparam T_N1W2 = 5;
  localparam T_NW = 6;
  localparam T_N1 = 7;
  localparam T_NE = 8;
  localparam T_N1E2 = 9;
  localparam T_W2 = 10;
  localparam T_W1 = 11;
  localparam T_C = 12;
  localparam T_E1 = 13;
  localparam T_E2 = 14;
  localparam T_S1W2 = 15;
  localparam T_SW = 16;
  localparam T_S1 = 17;
  localparam T_SE = 18;
  localparam T_S1E2 = 19;
  localparam T_S2W1 = 21;
  localparam T_S2 = 22;
  localparam T_S2E1 = 23;

  // Taps behind each result's saturation flag
  localparam [TAPS-1:0] SAT_FALLBACK = 25'b00100_01110_11111_01110_00100;
  localparam [TAPS-1:0] SAT_HORZ = 25'b00100_11111_11111_11111_00100;
  localparam [TAPS-1:0] SAT_VERT = 25'b01110_01110_11111_01110_01110;

  // Classes by position against the center pixel
  localparam [1:0] CLS_SELF = 2'd0;
  localparam [1:0] CLS_HORZ = 2'd1;
  localparam [1:0] CLS_VERT = 2'd2;
  localparam [1:0] CLS_DIAG = 2'd3;

  // Control bundle: valid, row parity, first row, last row, first beat, last beat
  localparam CTL_VALID = 0;
  localparam CTL_ROW_PAR = 1;
  localparam CTL_ROW_FIRST = 2;
  localparam CTL_ROW_LAST = 3;
  localparam CTL_BEAT_FIRST = 4;
  localparam CTL_BEAT_LAST = 5;
  localparam CTL_W = 6;

  // Stages from the tap registers to the selection stage
  localparam STAGES = 8;
  localparam STAGE_SELECT = STAGES - 1;
  localparam STAGE_CLASS = STAGES - 2;

  function [CELL_W-1:0] pick;
    input [1:0] sel;
    input [CELL_W-1:0] norm_cell;
    input [CELL_W-1:0] self_cell;
    input [CELL_W-1:0] far_cell;
    begin
      case (sel)
        SEL_NORM: pick = norm_cell;
        SEL_SELF: pick = self_cell;
        SEL_FAR:  pick = far_cell;
        SEL_ZERO: pick = {CELL_W{1'b0}};
        default:  pick = {CELL_W{1'b0}};
      endcase
    end
  endfunction

  // Select index of an offset: -2, -1, +1, +2 map to 0 to 3
  function integer sel_index;
    input integer offset;
    begin
      sel_index = (offset < 0) ? offset + RADIUS : offset + RADIUS - 1;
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

  // Clamp a signed estimate to the 12.2 range
  function [INT_W-1:0] clamp;
    input [PIX_W+4:0] value;
    begin
      if (value[PIX_W+4]) begin
        clamp = {INT_W{1'b0}};
      end else if (|value[PIX_W+3:INT_W]) begin
        clamp = {INT_W{1'b1}};
      end else begin
        clamp = value[INT_W-1:0];
      end
    end
  endfunction

  wire [SPAN*ROW_W-1:0] rows;
  reg  [     CTL_W-1:0] ctl_reg       [0:STAGES-1];
  wire [     CTL_W-1:0] ctl_in;
  wire [     CTL_W-1:0] ctl_select;
  wire [     CTL_W-1:0] ctl_class;
  reg  [          15:0] cls_next;
  reg  [          15:0] cls_reg;

  reg                   out_valid_reg;
  reg                   out_sof_reg;
  reg                   out_eol_reg;
  reg                   out_eof_reg;

  // Mirror the rows
  genvar row;
  genvar col;
  generate
    for (row = 0; row < SPAN; row = row + 1) begin : g_row
      for (col = 0; col < WIN_COLS; col = col + 1) begin : g_col
        localparam OFFSET = row - RADIUS;
        localparam SEL = sel_index(OFFSET);
        if (OFFSET == 0) begin : g_center
          assign rows[row*ROW_W+col*CELL_W+:CELL_W] =
              s_window[(RADIUS*WIN_COLS+col)*CELL_W+:CELL_W];
        end else begin : g_mirror
          assign rows[row*ROW_W+col*CELL_W+:CELL_W] = pick(
              s_vsel[2*SEL+:2],
              s_window[((RADIUS-OFFSET)*WIN_COLS+col)*CELL_W+:CELL_W],
              s_window[(RADIUS*WIN_COLS+col)*CELL_W+:CELL_W],
              s_window[((RADIUS+OFFSET)*WIN_COLS+col)*CELL_W+:CELL_W]
          );
        end
      end
    end
  endgenerate

  // Carry the control bundle beside the lanes
  assign ctl_in = {s_beat_last, s_beat_first, s_row_last, s_row_first, s_row_par, s_valid};
  assign ctl_select = ctl_reg[STAGE_SELECT];
  assign ctl_class = ctl_reg[STAGE_CLASS];

  always @(posedge aclk) begin : p_ctl
    integer stage;
    if (!aresetn) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        ctl_reg[stage] <= {CTL_W{1'b0}};
      end
    end else begin
      ctl_reg[0] <= ctl_in;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        ctl_reg[stage] <= ctl_reg[stage-1];
      end
    end
  end

  // Map each orientation to its class, per lane parity, beside the last stage
  reg [1:0] ori_self;
  reg [1:0] ori_horz;
  reg [1:0] ori_vert;

  always @* begin : p_cls
    integer parity;
    integer o;
    for (parity = 0; parity < 2; parity = parity + 1) begin
      ori_self = orientation(eff_layout, ctl_class[CTL_ROW_PAR], parity[0]);
      ori_horz = orientation(eff_layout, ctl_class[CTL_ROW_PAR], !parity[0]);
      ori_vert = orientation(eff_layout, !ctl_class[CTL_ROW_PAR], parity[0]);
      for (o = 0; o < 4; o = o + 1) begin
        if (ori_self == o[1:0]) cls_next[2*(4*parity+o)+:2] = CLS_SELF;
        else if (ori_horz == o[1:0]) cls_next[2*(4*parity+o)+:2] = CLS_HORZ;
        else if (ori_vert == o[1:0]) cls_next[2*(4*parity+o)+:2] = CLS_VERT;
        else cls_next[2*(4*parity+o)+:2] = CLS_DIAG;
      end
    end
  end

  always @(posedge aclk) begin
    cls_reg <= cls_next;
  end

  genvar lane;
  genvar tap_row;
  genvar tap_col;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [TAPS*CELL_W-1:0] taps;

      // Taps
      reg  [      PIX_W-1:0] p_reg              [0:TAPS-1];
      reg  [       TAPS-1:0] sat_reg;
      reg                    pad_reg;

      // First sums and differences
      reg  [        PIX_W:0] b_diff_h_reg;
      reg  [        PIX_W:0] b_diff_v_reg;
      reg  [        PIX_W:0] b_sum_h1_reg;
      reg  [        PIX_W:0] b_sum_v1_reg;
      reg  [        PIX_W:0] b_sum_h2_reg;
      reg  [        PIX_W:0] b_sum_v2_reg;
      reg  [        PIX_W:0] b_diag_top_reg;
      reg  [        PIX_W:0] b_diag_bot_reg;
      reg  [        PIX_W:0] b_vrow_top_reg;
      reg  [        PIX_W:0] b_vrow_bot_reg;
      reg  [        PIX_W:0] b_hcol_left_reg;
      reg  [        PIX_W:0] b_hcol_right_reg;
      reg  [      PIX_W-1:0] b_self_reg;
      reg                    b_sat_fall_reg;
      reg                    b_sat_horz_reg;
      reg                    b_sat_vert_reg;
      reg                    b_pad_reg;

      // Second differences and Hamilton-Adams partial sums
      reg  [      PIX_W-1:0] c_abs_h_reg;
      reg  [      PIX_W-1:0] c_abs_v_reg;
      reg  [      PIX_W+1:0] c_second_h_reg;
      reg  [      PIX_W+1:0] c_second_v_reg;
      reg  [      PIX_W+2:0] c_part_h_reg;
      reg  [      PIX_W+2:0] c_part_v_reg;
      reg  [        PIX_W:0] c_sum_h2_reg;
      reg  [        PIX_W:0] c_sum_v2_reg;
      reg  [      PIX_W+1:0] c_diag_reg;
      reg  [      PIX_W+1:0] c_vrow_reg;
      reg  [      PIX_W+1:0] c_hcol_reg;
      reg  [        PIX_W:0] c_sum_h1_reg;
      reg  [        PIX_W:0] c_sum_v1_reg;
      reg  [      PIX_W-1:0] c_self_reg;
      reg                    c_sat_fall_reg;
      reg                    c_sat_horz_reg;
      reg                    c_sat_vert_reg;
      reg                    c_pad_reg;

      // Estimates of h and v, and the weighted neighbors of d
      reg  [      PIX_W-1:0] d_abs_h_reg;
      reg  [      PIX_W-1:0] d_abs_v_reg;
      reg  [        PIX_W:0] d_abs_second_h_reg;
      reg  [        PIX_W:0] d_abs_second_v_reg;
      reg  [      PIX_W+3:0] d_est_h_reg;
      reg  [      PIX_W+3:0] d_est_v_reg;
      reg  [      PIX_W+2:0] d_weight_v_reg;
      reg  [      PIX_W+2:0] d_weight_h_reg;
      reg  [      PIX_W+1:0] d_diag_reg;
      reg  [      INT_W-1:0] d_bil_h_reg;
      reg  [      INT_W-1:0] d_bil_v_reg;
      reg  [      PIX_W-1:0] d_self_reg;
      reg                    d_sat_fall_reg;
      reg                    d_sat_horz_reg;
      reg                    d_sat_vert_reg;
      reg                    d_pad_reg;

      // Gradients and the d difference at 12.3
      reg  [      PIX_W+1:0] e_grad_h_reg;
      reg  [      PIX_W+1:0] e_grad_v_reg;
      reg  [      PIX_W+3:0] e_diff_dv_reg;
      reg  [      PIX_W+3:0] e_diff_dh_reg;
      reg  [      PIX_W+3:0] e_est_h_reg;
      reg  [      PIX_W+3:0] e_est_v_reg;
      reg  [      INT_W-1:0] e_bil_h_reg;
      reg  [      INT_W-1:0] e_bil_v_reg;
      reg  [      INT_W-1:0] e_bil_d_reg;
      reg  [      PIX_W-1:0] e_self_reg;
      reg                    e_sat_fall_reg;
      reg                    e_sat_horz_reg;
      reg                    e_sat_vert_reg;
      reg                    e_pad_reg;

      // Direction and rounded d differences
      reg                    f_horz_reg;
      reg  [      PIX_W+1:0] f_max_reg;
      reg  [      PIX_W+1:0] f_min_reg;
      reg  [      PIX_W+2:0] f_round_dv_reg;
      reg  [      PIX_W+2:0] f_round_dh_reg;
      reg  [      PIX_W+3:0] f_est_h_reg;
      reg  [      PIX_W+3:0] f_est_v_reg;
      reg  [      INT_W-1:0] f_bil_h_reg;
      reg  [      INT_W-1:0] f_bil_v_reg;
      reg  [      INT_W-1:0] f_bil_d_reg;
      reg  [      PIX_W-1:0] f_self_reg;
      reg                    f_sat_fall_reg;
      reg                    f_sat_edge_reg;
      reg                    f_pad_reg;

      // Ratio product and the d estimates
      reg  [      PIX_W+9:0] g_product_reg;
      reg  [      PIX_W+1:0] g_max_reg;
      reg  [      PIX_W+4:0] g_est_dh_reg;
      reg  [      PIX_W+4:0] g_est_dv_reg;
      reg  [      PIX_W+3:0] g_est_h_reg;
      reg  [      PIX_W+3:0] g_est_v_reg;
      reg                    g_horz_reg;
      reg  [      INT_W-1:0] g_bil_h_reg;
      reg  [      INT_W-1:0] g_bil_v_reg;
      reg  [      INT_W-1:0] g_bil_d_reg;
      reg  [      PIX_W-1:0] g_self_reg;
      reg                    g_sat_fall_reg;
      reg                    g_sat_edge_reg;
      reg                    g_pad_reg;

      // Fall-back test and clamped estimates
      reg                    h_fallback_reg;
      reg  [      INT_W-1:0] h_code_h_reg;
      reg  [      INT_W-1:0] h_code_v_reg;
      reg  [      INT_W-1:0] h_code_d_reg;
      reg  [      INT_W-1:0] h_bil_h_reg;
      reg  [      INT_W-1:0] h_bil_v_reg;
      reg  [      INT_W-1:0] h_bil_d_reg;
      reg  [      PIX_W-1:0] h_self_reg;
      reg                    h_sat_fall_reg;
      reg                    h_sat_edge_reg;
      reg                    h_pad_reg;

      // Mirror the columns of every tap
      for (tap_row = 0; tap_row < SPAN; tap_row = tap_row + 1) begin : g_tap_row
        for (tap_col = 0; tap_col < SPAN; tap_col = tap_col + 1) begin : g_tap_col
          localparam OFFSET = tap_col - RADIUS;
          localparam SEL = sel_index(OFFSET);
          localparam CENTER = lane + RADIUS;
          localparam TAP = tap_row * SPAN + tap_col;
          if (OFFSET == 0) begin : g_center
            assign taps[TAP*CELL_W+:CELL_W] = rows[tap_row*ROW_W+CENTER*CELL_W+:CELL_W];
          end else begin : g_mirror
            assign taps[TAP*CELL_W+:CELL_W] = pick(
                s_hsel[8*lane+2*SEL+:2],
                rows[tap_row*ROW_W+(CENTER+OFFSET)*CELL_W+:CELL_W],
                rows[tap_row*ROW_W+CENTER*CELL_W+:CELL_W],
                rows[tap_row*ROW_W+(CENTER-OFFSET)*CELL_W+:CELL_W]
            );
          end
        end
      end

      // Register the taps
      always @(posedge aclk) begin : p_taps
        integer t;
        for (t = 0; t < TAPS; t = t + 1) begin
          p_reg[t]   <= taps[t*CELL_W+:PIX_W];
          sat_reg[t] <= taps[t*CELL_W+PIX_W];
        end
        pad_reg <= taps[T_C*CELL_W+PIX_W+1];
      end

      // Form the first sums and differences
      always @(posedge aclk) begin
        b_diff_h_reg     <= {1'b0, p_reg[T_W1]} - {1'b0, p_reg[T_E1]};
        b_diff_v_reg     <= {1'b0, p_reg[T_N1]} - {1'b0, p_reg[T_S1]};
        b_sum_h1_reg     <= {1'b0, p_reg[T_W1]} + {1'b0, p_reg[T_E1]};
        b_sum_v1_reg     <= {1'b0, p_reg[T_N1]} + {1'b0, p_reg[T_S1]};
        b_sum_h2_reg     <= {1'b0, p_reg[T_W2]} + {1'b0, p_reg[T_E2]};
        b_sum_v2_reg     <= {1'b0, p_reg[T_N2]} + {1'b0, p_reg[T_S2]};
        b_diag_top_reg   <= {1'b0, p_reg[T_NW]} + {1'b0, p_reg[T_NE]};
        b_diag_bot_reg   <= {1'b0, p_reg[T_SW]} + {1'b0, p_reg[T_SE]};
        b_vrow_top_reg   <= {1'b0, p_reg[T_N1W2]} + {1'b0, p_reg[T_N1E2]};
        b_vrow_bot_reg   <= {1'b0, p_reg[T_S1W2]} + {1'b0, p_reg[T_S1E2]};
        b_hcol_left_reg  <= {1'b0, p_reg[T_N2W1]} + {1'b0, p_reg[T_S2W1]};
        b_hcol_right_reg <= {1'b0, p_reg[T_N2E1]} + {1'b0, p_reg[T_S2E1]};
        b_self_reg       <= p_reg[T_C];
        b_sat_fall_reg   <= |(sat_reg & SAT_FALLBACK);
        b_sat_horz_reg   <= |(sat_reg & SAT_HORZ);
        b_sat_vert_reg   <= |(sat_reg & SAT_VERT);
        b_pad_reg        <= pad_reg;
      end

      // Take magnitudes, second differences and partial estimates
      always @(posedge aclk) begin
        c_abs_h_reg    <= b_diff_h_reg[PIX_W] ? -b_diff_h_reg[PIX_W-1:0] : b_diff_h_reg[PIX_W-1:0];
        c_abs_v_reg    <= b_diff_v_reg[PIX_W] ? -b_diff_v_reg[PIX_W-1:0] : b_diff_v_reg[PIX_W-1:0];
        c_second_h_reg <= {1'b0, b_self_reg, 1'b0} - {1'b0, b_sum_h2_reg};
        c_second_v_reg <= {1'b0, b_self_reg, 1'b0} - {1'b0, b_sum_v2_reg};
        c_part_h_reg   <= {1'b0, b_sum_h1_reg, 1'b0} + {2'b00, b_self_reg, 1'b0};
        c_part_v_reg   <= {1'b0, b_sum_v1_reg, 1'b0} + {2'b00, b_self_reg, 1'b0};
        c_sum_h2_reg   <= b_sum_h2_reg;
        c_sum_v2_reg   <= b_sum_v2_reg;
        c_diag_reg     <= {1'b0, b_diag_top_reg} + {1'b0, b_diag_bot_reg};
        c_vrow_reg     <= {1'b0, b_vrow_top_reg} + {1'b0, b_vrow_bot_reg};
        c_hcol_reg     <= {1'b0, b_hcol_left_reg} + {1'b0, b_hcol_right_reg};
        c_sum_h1_reg   <= b_sum_h1_reg;
        c_sum_v1_reg   <= b_sum_v1_reg;
        c_self_reg     <= b_self_reg;
        c_sat_fall_reg <= b_sat_fall_reg;
        c_sat_horz_reg <= b_sat_horz_reg;
        c_sat_vert_reg <= b_sat_vert_reg;
        c_pad_reg      <= b_pad_reg;
      end

      // Finish the h and v estimates and weigh the d neighbors
      always @(posedge aclk) begin
        d_abs_h_reg <= c_abs_h_reg;
        d_abs_v_reg <= c_abs_v_reg;
        d_abs_second_h_reg <= c_second_h_reg[PIX_W+1] ? -c_second_h_reg[PIX_W:0] :
            c_second_h_reg[PIX_W:0];
        d_abs_second_v_reg <= c_second_v_reg[PIX_W+1] ? -c_second_v_reg[PIX_W:0] :
            c_second_v_reg[PIX_W:0];
        d_est_h_reg <= {1'b0, c_part_h_reg} - {3'b000, c_sum_h2_reg};
        d_est_v_reg <= {1'b0, c_part_v_reg} - {3'b000, c_sum_v2_reg};
        d_weight_v_reg <= {1'b0, c_vrow_reg} + {1'b0, c_sum_v1_reg, 1'b0};
        d_weight_h_reg <= {1'b0, c_hcol_reg} + {1'b0, c_sum_h1_reg, 1'b0};
        d_diag_reg <= c_diag_reg;
        d_bil_h_reg <= {c_sum_h1_reg, 1'b0};
        d_bil_v_reg <= {c_sum_v1_reg, 1'b0};
        d_self_reg <= c_self_reg;
        d_sat_fall_reg <= c_sat_fall_reg;
        d_sat_horz_reg <= c_sat_horz_reg;
        d_sat_vert_reg <= c_sat_vert_reg;
        d_pad_reg <= c_pad_reg;
      end

      // Sum the gradients and form the d differences at 12.3
      always @(posedge aclk) begin
        e_grad_h_reg   <= {2'b00, d_abs_h_reg} + {1'b0, d_abs_second_h_reg};
        e_grad_v_reg   <= {2'b00, d_abs_v_reg} + {1'b0, d_abs_second_v_reg};
        e_diff_dv_reg  <= {1'b0, d_diag_reg, 1'b0} - {1'b0, d_weight_v_reg};
        e_diff_dh_reg  <= {1'b0, d_diag_reg, 1'b0} - {1'b0, d_weight_h_reg};
        e_est_h_reg    <= d_est_h_reg;
        e_est_v_reg    <= d_est_v_reg;
        e_bil_h_reg    <= d_bil_h_reg;
        e_bil_v_reg    <= d_bil_v_reg;
        e_bil_d_reg    <= d_diag_reg;
        e_self_reg     <= d_self_reg;
        e_sat_fall_reg <= d_sat_fall_reg;
        e_sat_horz_reg <= d_sat_horz_reg;
        e_sat_vert_reg <= d_sat_vert_reg;
        e_pad_reg      <= d_pad_reg;
      end

      // Pick the direction and round the d differences to 12.2, half up
      wire horz = e_grad_h_reg <= e_grad_v_reg;

      always @(posedge aclk) begin
        f_horz_reg     <= horz;
        f_max_reg      <= horz ? e_grad_v_reg : e_grad_h_reg;
        f_min_reg      <= horz ? e_grad_h_reg : e_grad_v_reg;
        f_round_dv_reg <= e_diff_dv_reg[PIX_W+3:1] + {{(PIX_W + 2) {1'b0}}, e_diff_dv_reg[0]};
        f_round_dh_reg <= e_diff_dh_reg[PIX_W+3:1] + {{(PIX_W + 2) {1'b0}}, e_diff_dh_reg[0]};
        f_est_h_reg    <= e_est_h_reg;
        f_est_v_reg    <= e_est_v_reg;
        f_bil_h_reg    <= e_bil_h_reg;
        f_bil_v_reg    <= e_bil_v_reg;
        f_bil_d_reg    <= e_bil_d_reg;
        f_self_reg     <= e_self_reg;
        f_sat_fall_reg <= e_sat_fall_reg;
        f_sat_edge_reg <= horz ? e_sat_horz_reg : e_sat_vert_reg;
        f_pad_reg      <= e_pad_reg;
      end

      // Multiply the smaller gradient by the ratio, and add the d differences
      always @(posedge aclk) begin
        g_product_reg <= {{(PIX_W - 6) {1'b0}}, cfg_ratio} * f_min_reg;
        g_max_reg <= f_max_reg;
        g_est_dh_reg   <= {f_est_v_reg[PIX_W+3], f_est_v_reg} +
            {{2{f_round_dv_reg[PIX_W+2]}}, f_round_dv_reg};
        g_est_dv_reg   <= {f_est_h_reg[PIX_W+3], f_est_h_reg} +
            {{2{f_round_dh_reg[PIX_W+2]}}, f_round_dh_reg};
        g_est_h_reg <= f_est_h_reg;
        g_est_v_reg <= f_est_v_reg;
        g_horz_reg <= f_horz_reg;
        g_bil_h_reg <= f_bil_h_reg;
        g_bil_v_reg <= f_bil_v_reg;
        g_bil_d_reg <= f_bil_d_reg;
        g_self_reg <= f_self_reg;
        g_sat_fall_reg <= f_sat_fall_reg;
        g_sat_edge_reg <= f_sat_edge_reg;
        g_pad_reg <= f_pad_reg;
      end

      // Compare against the ratio and clamp the estimates
      always @(posedge aclk) begin
        h_fallback_reg <= ({4'b0000, g_max_reg, 4'b0000} <= g_product_reg);
        h_code_h_reg   <= clamp({g_est_h_reg[PIX_W+3], g_est_h_reg});
        h_code_v_reg   <= clamp({g_est_v_reg[PIX_W+3], g_est_v_reg});
        h_code_d_reg   <= clamp(g_horz_reg ? g_est_dh_reg : g_est_dv_reg);
        h_bil_h_reg    <= g_bil_h_reg;
        h_bil_v_reg    <= g_bil_v_reg;
        h_bil_d_reg    <= g_bil_d_reg;
        h_self_reg     <= g_self_reg;
        h_sat_fall_reg <= g_sat_fall_reg;
        h_sat_edge_reg <= g_sat_edge_reg;
        h_pad_reg      <= g_pad_reg;
      end

      // Choose edge or bilinear codes and place each orientation
      reg [PIXEL_W-1:0] pixel;
      reg [PIXEL_W-1:0] out_int_reg;
      reg               out_sat_reg;
      reg               out_pad_reg;

      always @* begin : p_place
        integer o;
        for (o = 0; o < 4; o = o + 1) begin
          case (cls_reg[2*(4*(lane%2)+o)+:2])
            CLS_SELF: pixel[o*INT_W+:INT_W] = {h_self_reg, 2'b00};
            CLS_HORZ: pixel[o*INT_W+:INT_W] = h_fallback_reg ? h_bil_h_reg : h_code_h_reg;
            CLS_VERT: pixel[o*INT_W+:INT_W] = h_fallback_reg ? h_bil_v_reg : h_code_v_reg;
            default:  pixel[o*INT_W+:INT_W] = h_fallback_reg ? h_bil_d_reg : h_code_d_reg;
          endcase
        end
      end

      always @(posedge aclk) begin
        out_int_reg <= h_pad_reg ? {PIXEL_W{1'b0}} : pixel;
        out_sat_reg <= !h_pad_reg && (h_fallback_reg ? h_sat_fall_reg : h_sat_edge_reg);
        out_pad_reg <= h_pad_reg;
      end

      assign m_int[lane*PIXEL_W+:PIXEL_W] = out_int_reg;
      assign m_sat[lane] = out_sat_reg;
      assign m_pad[lane] = out_pad_reg;
    end
  endgenerate

  // Emit every beat of the center row
  always @(posedge aclk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
      out_sof_reg   <= 1'b0;
      out_eol_reg   <= 1'b0;
      out_eof_reg   <= 1'b0;
    end else begin
      out_valid_reg <= ctl_select[CTL_VALID];
      out_sof_reg   <= ctl_select[CTL_VALID] && ctl_select[CTL_ROW_FIRST] &&
          ctl_select[CTL_BEAT_FIRST];
      out_eol_reg <= ctl_select[CTL_VALID] && ctl_select[CTL_BEAT_LAST];
      out_eof_reg <= ctl_select[CTL_VALID] && ctl_select[CTL_BEAT_LAST] && ctl_select[CTL_ROW_LAST];
    end
  end

  assign m_valid = out_valid_reg;
  assign m_sof   = out_sof_reg;
  assign m_eol   = out_eol_reg;
  assign m_eof   = out_eof_reg;

endmodule
