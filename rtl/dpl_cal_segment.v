// Calibration grid segment generator

`include "dpl_defs.vh"

module dpl_cal_segment #(
    parameter CREDITS = 6,
    parameter COEFS   = 12,
    parameter ACC_W   = 28,
    parameter STEP_W  = 23,
    parameter BEAT_W  = 11
) (
    input  wire                        aclk,
    input  wire                        aresetn,
    // The width is a multiple of four
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `DPL_X_W-1:0] act_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        `DPL_X_W-1:0] act_x0,
    input  wire [        `DPL_Y_W-2:0] act_y0,
    input  wire                        act_half,
    input  wire [                 5:0] act_cal_knots_x,
    input  wire [                 5:0] act_cal_knots_y,
    input  wire [                 8:0] act_cal_spacing,
    input  wire                        act_cal_bank,
    input  wire                        act_cal_bypass,
    input  wire                        frame_start,
    input  wire                        cal_wr_en,
    input  wire                        cal_wr_bank,
    input  wire [ `DPL_KNOT_IDX_W-1:0] cal_wr_knot,
    input  wire [     `DPL_KNOT_W-1:0] cal_wr_data,
    input  wire                        segment_pop,
    output wire                        segment_push,
    output wire                        segment_first,
    output wire [          BEAT_W-1:0] segment_begin,
    output wire [      `DPL_LANES-1:0] segment_lanes,
    output wire [     COEFS*ACC_W-1:0] segment_seed,
    output wire [    COEFS*STEP_W-1:0] segment_step,
    output wire [COEFS*(STEP_W+2)-1:0] segment_step3
);

  localparam LANES = `DPL_LANES;
  localparam COEF_W = `DPL_COEF_W;
  localparam X_W = `DPL_X_W;
  localparam Y0_W = `DPL_Y_W - 1;
  localparam KNOT_W = `DPL_KNOT_W;

  // Fixed-point widths
  localparam RECIP_W = 17;
  localparam FY_W = 15;
  localparam OFF_W = 8;

  // Geometry widths
  localparam KNOT_IDX_W = 6;
  localparam SPAN_W = 11;
  localparam SEARCH_W = 14;
  localparam POSITION_W = 15;
  localparam CELL_W = 8;
  localparam ADDR_W = 10;
  localparam CREDIT_W = 4;
  localparam LINE_PRODUCT_W = CELL_W + RECIP_W;

  // Element tag fields
  localparam TAG_BEGIN = LANES;
  localparam TAG_OFFSET = TAG_BEGIN + BEAT_W;
  localparam TAG_NEGATE = TAG_OFFSET + OFF_W;
  localparam TAG_ODD = TAG_NEGATE + 1;
  localparam TAG_CLAMP = TAG_ODD + 1;
  localparam TAG_FY = TAG_CLAMP + 1;
  localparam TAG_FIRST = TAG_FY + FY_W;
  localparam TAG_EMIT = TAG_FIRST + 1;
  localparam TAG_W = TAG_EMIT + 1;
  localparam STAGES = 11;

  localparam [5:0] KNOTS_MIN = 6'd2;
  localparam [5:0] KNOTS_MAX = `DPL_KNOTS_MAX;
  localparam [8:0] SPACING_MIN = 9'd32;
  localparam [8:0] SPACING_MAX = 9'd256;
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = CREDITS;

  // Ideal analysis matrix, coefficient 4r + i
  localparam [COEFS*COEF_W-1:0] IDEAL = {
    16'hC000,
    16'h0000,
    16'h4000,
    16'h0000,
    16'h0000,
    16'hC000,
    16'h0000,
    16'h4000,
    16'h0000,
    16'h4000,
    16'h0000,
    16'h4000
  };

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PREP = 3'd1;
  localparam [2:0] ST_SEARCH = 3'd2;
  localparam [2:0] ST_LINE_MUL = 3'd3;
  localparam [2:0] ST_LINE_FY = 3'd4;
  localparam [2:0] ST_COLS = 3'd5;

  reg         [               2:0] state_reg;
  reg         [               2:0] state_next;

  // Frame configuration
  reg         [               8:0] cfg_spacing_reg;
  reg         [        SPAN_W-1:0] cfg_span2_reg;
  reg         [        SPAN_W-1:0] cfg_span3_reg;
  reg         [        SPAN_W-1:0] cfg_span4_reg;
  reg         [    KNOT_IDX_W-1:0] cfg_last_x_reg;
  reg         [    KNOT_IDX_W-1:0] cfg_last_y_reg;
  reg         [       RECIP_W-1:0] cfg_recip_reg;
  reg         [        BEAT_W-1:0] cfg_beats_reg;
  reg                              cfg_half_reg;
  reg                              cfg_bypass_reg;
  reg                              cfg_bank_reg;
  reg         [           X_W-1:0] cfg_x0_reg;
  reg         [          Y0_W-1:0] cfg_y0_reg;

  wire        [               5:0] knots_x;
  wire        [               5:0] knots_y;
  wire        [               8:0] spacing;
  wire        [       RECIP_W-1:0] recip;
  wire        [        BEAT_W-1:0] beats_half;

  // First cell search
  reg         [    KNOT_IDX_W-1:0] search_x_count_reg;
  reg         [      SEARCH_W-1:0] search_x_position_reg;
  reg         [    KNOT_IDX_W-1:0] search_y_count_reg;
  reg         [      SEARCH_W-1:0] search_y_position_reg;
  wire        [               2:0] advance_x;
  wire        [               2:0] advance_y;

  // Frame start cell and line state
  reg         [    KNOT_IDX_W-1:0] first_x_reg;
  reg         [        CELL_W-1:0] first_u_reg;
  reg         [    KNOT_IDX_W-1:0] line_y_reg;
  reg         [        CELL_W-1:0] line_t_reg;
  // The product stays below 2^21, and bits below 5 do not reach the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [LINE_PRODUCT_W-1:0] line_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [          FY_W-1:0] line_fy_reg;
  reg         [        ADDR_W-1:0] line_even_base_reg;
  reg         [        ADDR_W-1:0] line_odd_base_reg;
  reg                              line_clamp_reg;
  reg                              line_odd_reg;
  wire        [               8:0] line_t_sum;
  wire                             line_wrap;
  // Row offsets and knot rows stay below their top bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [               8:0] line_t_wrapped;
  wire        [    KNOT_IDX_W-1:0] line_y_next;
  wire        [        CELL_W-1:0] line_t_next;
  wire        [    KNOT_IDX_W-1:0] line_even_row;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [               3:0] line_odd_row;

  // Segment walk along the line
  reg         [    KNOT_IDX_W-1:0] segment_index_reg;
  reg signed  [    POSITION_W-1:0] segment_position_reg;
  reg                              segment_first_reg;
  reg                              column_first_reg;
  reg         [      CREDIT_W-1:0] credits_reg;
  wire                             issue_first;
  wire                             issue_emit;
  wire                             issue;
  wire        [    KNOT_IDX_W-1:0] issue_column;
  wire signed [    POSITION_W-1:0] position_next;
  // A segment that starts in the line begins below beat 2^11
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [          BEAT_W:0] beat_now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [          BEAT_W:0] beat_next;
  wire                             segment_more;
  wire        [               2:0] lane_phase;
  wire        [         LANES-1:0] issue_lanes;
  wire        [         OFF_W-1:0] issue_offset;
  wire        [        BEAT_W-1:0] issue_begin;
  wire        [         TAG_W-1:0] issue_tag;

  // Element pipeline
  reg         [        STAGES-1:0] valid_reg;
  reg         [         TAG_W-1:0] tag_reg               [0:STAGES-1];
  reg         [        ADDR_W-1:0] even_addr_reg;
  reg         [        ADDR_W-1:0] odd_addr_reg;
  wire        [        KNOT_W-1:0] even_data;
  wire        [        KNOT_W-1:0] odd_data;

  // Tag fields by stage
  wire                             tag1_odd;
  wire                             tag1_clamp;
  wire        [          FY_W-1:0] tag2_fy;
  wire                             tag5_emit;
  wire        [         OFF_W-1:0] tag7_offset;
  wire                             tag7_negate;

  // Clamp the grid fields to their range
  assign knots_x = (act_cal_knots_x < KNOTS_MIN) ? KNOTS_MIN
      : (act_cal_knots_x > KNOTS_MAX) ? KNOTS_MAX : act_cal_knots_x;
  assign knots_y = (act_cal_knots_y < KNOTS_MIN) ? KNOTS_MIN
      : (act_cal_knots_y > KNOTS_MAX) ? KNOTS_MAX : act_cal_knots_y;
  assign spacing = (act_cal_spacing < SPACING_MIN) ? SPACING_MIN
      : (act_cal_spacing > SPACING_MAX) ? SPACING_MAX : act_cal_spacing;

  dpl_cal_recip u_recip (
      .spacing(spacing),
      .recip  (recip)
  );

  // Round the half-resolution line up to whole beats
  assign beats_half = {1'b0, act_width[X_W-1:3]} + {{(BEAT_W - 1) {1'b0}}, act_width[2]};

  // Capture the frame configuration
  always @(posedge aclk) begin
    if (state_reg == ST_PREP) begin
      cfg_spacing_reg <= spacing;
      cfg_span2_reg <= {1'b0, spacing, 1'b0};
      cfg_span3_reg <= {2'b00, spacing} + {1'b0, spacing, 1'b0};
      cfg_span4_reg <= {spacing, 2'b00};
      cfg_last_x_reg <= knots_x - 1'b1;
      cfg_last_y_reg <= knots_y - 1'b1;
      cfg_recip_reg <= recip;
      cfg_beats_reg <= act_half ? beats_half : act_width[X_W-1:2];
      cfg_half_reg <= act_half;
      cfg_bypass_reg <= act_cal_bypass;
      cfg_bank_reg <= act_cal_bank;
      cfg_x0_reg <= act_x0;
      cfg_y0_reg <= act_y0;
    end
  end

  // Step up to four knots a cycle towards the frame origin
  function [2:0] knot_advance;
    input [SEARCH_W-1:0] position;
    input [KNOT_IDX_W-1:0] count;
    input [12:0] target;
    input [KNOT_IDX_W-1:0] last;
    input [8:0] span1;
    input [SPAN_W-1:0] span2;
    input [SPAN_W-1:0] span3;
    input [SPAN_W-1:0] span4;
    reg [3:0] fits;
    reg [KNOT_IDX_W:0] room;
    begin
      room = {1'b0, last} - {1'b0, count};
      fits[0] = ({1'b0, position} + {6'd0, span1} <= {2'b00, target}) && (room >= 7'd1);
      fits[1] = ({1'b0, position} + {4'd0, span2} <= {2'b00, target}) && (room >= 7'd2);
      fits[2] = ({1'b0, position} + {4'd0, span3} <= {2'b00, target}) && (room >= 7'd3);
      fits[3] = ({1'b0, position} + {4'd0, span4} <= {2'b00, target}) && (room >= 7'd4);
      knot_advance = fits[3] ? 3'd4 : fits[2] ? 3'd3 : fits[1] ? 3'd2 : fits[0] ? 3'd1 : 3'd0;
    end
  endfunction

  assign advance_x = knot_advance(
      search_x_position_reg,
      search_x_count_reg,
      cfg_x0_reg,
      cfg_last_x_reg,
      cfg_spacing_reg,
      cfg_span2_reg,
      cfg_span3_reg,
      cfg_span4_reg
  );
  assign advance_y = knot_advance(
      search_y_position_reg,
      search_y_count_reg,
      cfg_y0_reg,
      cfg_last_y_reg,
      cfg_spacing_reg,
      cfg_span2_reg,
      cfg_span3_reg,
      cfg_span4_reg
  );

  // Advance the knot row by one output line
  assign line_t_sum = {1'b0, line_t_reg} + (cfg_half_reg ? 9'd2 : 9'd1);
  assign line_wrap = (line_t_sum >= cfg_spacing_reg);
  assign line_t_wrapped = line_wrap ? line_t_sum - cfg_spacing_reg : line_t_sum;
  assign line_y_next    = (line_y_reg == cfg_last_y_reg) ? line_y_reg
      : line_y_reg + {{(KNOT_IDX_W - 1) {1'b0}}, line_wrap};
  assign line_t_next    = (line_y_next == cfg_last_y_reg) ? {CELL_W{1'b0}}
      : line_t_wrapped[CELL_W-1:0];

  // Rows of the line's cell in the even and odd memories
  assign line_even_row = (line_y_reg + 1'b1) >> 1;
  assign line_odd_row = line_y_reg[4:1];

  // Next element along the line
  assign issue_first = (state_reg == ST_COLS) && column_first_reg;
  assign issue_emit = (state_reg == ST_COLS) && !column_first_reg && (credits_reg < CREDIT_LIMIT);
  assign issue = issue_first || issue_emit;
  assign issue_column = (column_first_reg || (segment_index_reg == cfg_last_x_reg))
      ? segment_index_reg : segment_index_reg + 1'b1;

  assign position_next = segment_position_reg + $signed(
      {{(POSITION_W - 9) {1'b0}}, cfg_spacing_reg}
  );
  assign beat_now = cfg_half_reg ? {1'b0, segment_position_reg[POSITION_W-2:3]}
      : segment_position_reg[POSITION_W-2:2];
  assign beat_next = cfg_half_reg ? {1'b0, position_next[POSITION_W-2:3]}
      : position_next[POSITION_W-2:2];
  assign segment_more = (segment_index_reg != cfg_last_x_reg) && (beat_next < {1'b0, cfg_beats_reg});

  // A knot inside a beat hands the lanes at or past it to the new segment
  assign lane_phase  = segment_first_reg ? 3'd0 : cfg_half_reg ? segment_position_reg[2:0]
      : {1'b0, segment_position_reg[1:0]};
  assign issue_lanes[0] = (lane_phase == 3'd0);
  assign issue_lanes[1] = cfg_half_reg ? (lane_phase <= 3'd2) : (lane_phase <= 3'd1);
  assign issue_lanes[2] = cfg_half_reg ? (lane_phase <= 3'd4) : (lane_phase <= 3'd2);
  assign issue_lanes[3] = cfg_half_reg ? (lane_phase <= 3'd6) : 1'b1;
  assign issue_offset = segment_first_reg ? first_u_reg : {{(OFF_W - 3) {1'b0}}, lane_phase};
  assign issue_begin = segment_first_reg ? {BEAT_W{1'b0}} : beat_now[BEAT_W-1:0];
  assign issue_tag = {
    issue_emit,
    segment_first_reg,
    line_fy_reg,
    line_clamp_reg,
    line_odd_reg,
    !segment_first_reg,
    issue_offset,
    issue_begin,
    issue_lanes
  };

  // Control state
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_PREP:     state_next = ST_SEARCH;
      ST_SEARCH:   if (advance_x == 3'd0 && advance_y == 3'd0) state_next = ST_LINE_MUL;
      ST_LINE_MUL: state_next = ST_LINE_FY;
      ST_LINE_FY:  state_next = ST_COLS;
      ST_COLS:     if (issue_emit && !segment_more) state_next = ST_LINE_MUL;
      default:     state_next = state_reg;
    endcase
    if (frame_start) begin
      state_next = ST_PREP;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Search, line and segment walk
  always @(posedge aclk) begin
    if (!aresetn) begin
      search_x_count_reg    <= {KNOT_IDX_W{1'b0}};
      search_x_position_reg <= {SEARCH_W{1'b0}};
      search_y_count_reg    <= {KNOT_IDX_W{1'b0}};
      search_y_position_reg <= {SEARCH_W{1'b0}};
      first_x_reg           <= {KNOT_IDX_W{1'b0}};
      first_u_reg           <= {CELL_W{1'b0}};
      line_y_reg            <= {KNOT_IDX_W{1'b0}};
      line_t_reg            <= {CELL_W{1'b0}};
      segment_index_reg     <= {KNOT_IDX_W{1'b0}};
      segment_position_reg  <= {POSITION_W{1'b0}};
      segment_first_reg     <= 1'b0;
      column_first_reg      <= 1'b0;
    end else begin
      case (state_reg)
        ST_PREP: begin
          search_x_count_reg <= {KNOT_IDX_W{1'b0}};
          search_x_position_reg <= {SEARCH_W{1'b0}};
          search_y_count_reg <= {KNOT_IDX_W{1'b0}};
          search_y_position_reg <= {SEARCH_W{1'b0}};
        end
        ST_SEARCH: begin
          search_x_count_reg <= search_x_count_reg + {3'd0, advance_x};
          search_y_count_reg <= search_y_count_reg + {3'd0, advance_y};
          case (advance_x)
            3'd1: search_x_position_reg <= search_x_position_reg + {5'd0, cfg_spacing_reg};
            3'd2: search_x_position_reg <= search_x_position_reg + {3'd0, cfg_span2_reg};
            3'd3: search_x_position_reg <= search_x_position_reg + {3'd0, cfg_span3_reg};
            3'd4: search_x_position_reg <= search_x_position_reg + {3'd0, cfg_span4_reg};
            default: search_x_position_reg <= search_x_position_reg;
          endcase
          case (advance_y)
            3'd1: search_y_position_reg <= search_y_position_reg + {5'd0, cfg_spacing_reg};
            3'd2: search_y_position_reg <= search_y_position_reg + {3'd0, cfg_span2_reg};
            3'd3: search_y_position_reg <= search_y_position_reg + {3'd0, cfg_span3_reg};
            3'd4: search_y_position_reg <= search_y_position_reg + {3'd0, cfg_span4_reg};
            default: search_y_position_reg <= search_y_position_reg;
          endcase

          // Clamp past the last knot by dropping the offset into its cell
          if (advance_x == 3'd0 && advance_y == 3'd0) begin
            first_x_reg <= search_x_count_reg;
            first_u_reg <= (search_x_count_reg == cfg_last_x_reg) ? {CELL_W{1'b0}}
                : cfg_x0_reg[CELL_W-1:0] - search_x_position_reg[CELL_W-1:0];
            line_y_reg <= search_y_count_reg;
            line_t_reg  <= (search_y_count_reg == cfg_last_y_reg) ? {CELL_W{1'b0}}
                : cfg_y0_reg[CELL_W-1:0] - search_y_position_reg[CELL_W-1:0];
          end
        end
        ST_LINE_MUL: begin
          segment_index_reg <= first_x_reg;
          segment_position_reg <= -$signed({{(POSITION_W - CELL_W) {1'b0}}, first_u_reg});
          segment_first_reg <= 1'b1;
          column_first_reg <= 1'b1;
        end
        ST_COLS: begin
          if (issue_first) begin
            column_first_reg <= 1'b0;
          end
          if (issue_emit) begin
            if (segment_more) begin
              segment_index_reg <= segment_index_reg + 1'b1;
              segment_position_reg <= position_next;
              segment_first_reg <= 1'b0;
            end else begin
              line_y_reg <= line_y_next;
              line_t_reg <= line_t_next;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Vertical fraction and row addresses of the line
  always @(posedge aclk) begin
    if (state_reg == ST_LINE_MUL) begin
      line_product_reg   <= {{(RECIP_W - CELL_W) {1'b0}}, line_t_reg} * cfg_recip_reg;
      line_even_base_reg <= {line_even_row[4:0], 5'b00000} + {5'd0, line_even_row[4:0]};
      line_odd_base_reg  <= {1'b0, line_odd_row, 5'b00000} + {6'd0, line_odd_row};
      line_clamp_reg     <= (line_y_reg == cfg_last_y_reg);
      line_odd_reg       <= line_y_reg[0];
    end
    if (state_reg == ST_LINE_FY) begin
      line_fy_reg <= line_product_reg[6+:FY_W] + {{(FY_W - 1) {1'b0}}, line_product_reg[5]};
    end
  end

  // Segments issued and not yet taken by the stepper
  always @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      credits_reg <= {CREDIT_W{1'b0}};
    end else begin
      credits_reg <= credits_reg + {{(CREDIT_W - 1) {1'b0}}, issue_emit}
          - {{(CREDIT_W - 1) {1'b0}}, segment_pop};
    end
  end

  // Element valid pipeline
  integer stage;
  always @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg[0] <= issue;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
      end

      // Drop the element that opens a line once its column is stored
      valid_reg[6] <= valid_reg[5] && tag5_emit;
    end
  end

  always @(posedge aclk) begin
    tag_reg[0] <= issue_tag;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  always @(posedge aclk) begin
    if (issue) begin
      even_addr_reg <= line_even_base_reg + {{(ADDR_W - KNOT_IDX_W) {1'b0}}, issue_column};
      odd_addr_reg  <= line_odd_base_reg + {{(ADDR_W - KNOT_IDX_W) {1'b0}}, issue_column};
    end
  end

  assign tag1_odd   = tag_reg[1][TAG_ODD];
  assign tag1_clamp = tag_reg[1][TAG_CLAMP];
  assign tag2_fy    = tag_reg[2][TAG_FY+:FY_W];
  assign tag5_emit  = tag_reg[5][TAG_EMIT];
  assign tag7_offset   = tag_reg[7][TAG_OFFSET+:OFF_W];
  assign tag7_negate   = tag_reg[7][TAG_NEGATE];

  dpl_cal_knots u_knots (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .wr_en       (cal_wr_en),
      .wr_bank     (cal_wr_bank),
      .wr_knot     (cal_wr_knot),
      .wr_data     (cal_wr_data),
      .rd_en       (valid_reg[0] && !cfg_bypass_reg),
      .rd_bank     (cfg_bank_reg),
      .rd_even_addr(even_addr_reg),
      .rd_odd_addr (odd_addr_reg),
      .rd_even_data(even_data),
      .rd_odd_data (odd_data)
  );

  // Segment arithmetic of each coefficient
  genvar c;
  generate
    for (c = 0; c < COEFS; c = c + 1) begin : g_coef
      dpl_cal_coef #(
          .IDEAL  (IDEAL[c*COEF_W+:COEF_W]),
          .RECIP_W(RECIP_W),
          .FY_W   (FY_W),
          .OFF_W  (OFF_W),
          .ACC_W  (ACC_W),
          .STEP_W (STEP_W)
      ) u_coef (
          .aclk         (aclk),
          .bypass       (cfg_bypass_reg),
          .half         (cfg_half_reg),
          .recip        (cfg_recip_reg),
          .knot_odd     (tag1_odd),
          .knot_clamp   (tag1_clamp),
          .even_word    (even_data[c*COEF_W+:COEF_W]),
          .odd_word     (odd_data[c*COEF_W+:COEF_W]),
          .fy           (tag2_fy),
          .column_valid (valid_reg[5]),
          .offset       (tag7_offset),
          .offset_negate(tag7_negate),
          .seed         (segment_seed[c*ACC_W+:ACC_W]),
          .step         (segment_step[c*STEP_W+:STEP_W]),
          .step3        (segment_step3[c*(STEP_W+2)+:STEP_W+2])
      );
    end
  endgenerate

  // Segment to the stepper
  assign segment_push  = valid_reg[STAGES-1];
  assign segment_first = tag_reg[STAGES-1][TAG_FIRST];
  assign segment_begin = tag_reg[STAGES-1][TAG_BEGIN+:BEAT_W];
  assign segment_lanes = tag_reg[STAGES-1][LANES-1:0];

endmodule
