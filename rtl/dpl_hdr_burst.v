// State buffer burst walker

`include "dpl_hdr_defs.vh"

module dpl_hdr_burst (
    input wire aclk,
    input wire aresetn,

    // Frame settings, stable from start to the frame's last burst. Addresses
    // are whole bus words and widths whole beats, so their low bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `DPL_HDR_X_W-1:0] act_width,
    input wire [     `DPL_HDR_Y_W-1:0] act_height,
    input wire [  `DPL_HDR_ADDR_W-1:0] act_base,
    input wire [ `DPL_HDR_PITCH_W-1:0] act_pitch,
    input wire [`DPL_HDR_STRIDE_W-1:0] act_stride,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                         start,
    input wire [                  1:0] buffer,

    // Burst at the head of the frame
    output wire                       burst_valid,
    output wire [`DPL_HDR_ADDR_W-6:0] burst_addr,
    output wire [                4:0] burst_words,
    output wire                       burst_row_end,
    output wire                       burst_half,
    output wire                       burst_frame_end,
    input  wire                       burst_next,

    // Bus words of one row
    output wire [`DPL_HDR_X_W-4:0] row_words
);

  localparam WORD_ADDR_W = `DPL_HDR_ADDR_W - 5;
  localparam OFF_W = 7;
  localparam PAGE_W = WORD_ADDR_W - OFF_W;
  localparam STEP_W = `DPL_HDR_STRIDE_W - 5;
  localparam ROW_HI_W = WORD_ADDR_W - STEP_W;
  localparam SPAN_W = `DPL_HDR_PITCH_W - 4;
  localparam BASE_LO_W = 18;
  localparam BASE_HI_W = WORD_ADDR_W - BASE_LO_W;
  localparam ROW_WORDS_W = `DPL_HDR_X_W - 3;
  localparam [4:0] BURST_MAX = `DPL_HDR_BURST_MAX;
  localparam [OFF_W:0] PAGE_WORDS = 8'd128;
  localparam [`DPL_HDR_Y_W-1:0] LAST_ROW = 1;

  // Buffer offset and its low half sum
  reg  [          SPAN_W-1:0] span;
  reg  [SPAN_W-BASE_LO_W-1:0] span_hi_reg;
  reg                         load_reg;
  reg                         base_carry_reg;
  reg  [       BASE_LO_W-1:0] base_lo_reg;
  wire [       BASE_HI_W-1:0] base_hi;
  wire [     WORD_ADDR_W-1:0] buffer_base;
  wire [          STEP_W-1:0] stride_words;

  // Walk position, with its increments one cycle behind
  reg                         active_reg;
  reg                         settle_reg;
  reg  [          PAGE_W-1:0] page_reg;
  reg  [          PAGE_W-1:0] page_next_reg;
  reg  [           OFF_W-1:0] off_reg;
  reg  [        ROW_HI_W-1:0] row_hi_reg;
  reg  [        ROW_HI_W-1:0] row_hi_next_reg;
  reg  [          STEP_W-1:0] row_lo_reg;
  reg                         row_carry_reg;
  reg  [     ROW_WORDS_W-1:0] left_reg;
  reg  [    `DPL_HDR_Y_W-1:0] rows_left_reg;
  reg  [     ROW_WORDS_W-1:0] row_words_reg;

  // Burst at the head
  reg                         head_valid_reg;
  reg  [     WORD_ADDR_W-1:0] head_addr_reg;
  reg  [                 4:0] head_words_reg;
  reg                         head_row_end_reg;
  reg                         head_frame_end_reg;

  wire                        fill;
  wire [             OFF_W:0] page_room;
  wire [                 4:0] left_cut;
  wire [                 4:0] room_cut;
  wire [                 4:0] count;
  wire                        row_end;
  wire                        frame_end;
  wire [            STEP_W:0] row_step;
  wire [            STEP_W:0] load_step;
  wire [             OFF_W:0] off_sum;

  assign stride_words = act_stride[`DPL_HDR_STRIDE_W-1:5];

  // Select the buffer's offset, never a product
  always @(*) begin
    case (buffer)
      2'd0:    span = {SPAN_W{1'b0}};
      2'd1:    span = {1'b0, act_pitch[`DPL_HDR_PITCH_W-1:5]};
      default: span = {act_pitch[`DPL_HDR_PITCH_W-1:5], 1'b0};
    endcase
  end

  // Add the offset in two halves over two cycles
  always @(posedge aclk) begin
    if (!aresetn) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= start;
    end
  end

  always @(posedge aclk) begin
    if (start) begin
      span_hi_reg <= span[SPAN_W-1:BASE_LO_W];
      {base_carry_reg, base_lo_reg} <= {1'b0, act_base[5+:BASE_LO_W]} + {1'b0, span[BASE_LO_W-1:0]};
    end
  end

  assign base_hi = act_base[`DPL_HDR_ADDR_W-1:5+BASE_LO_W]
      + {{(BASE_HI_W - SPAN_W + BASE_LO_W) {1'b0}}, span_hi_reg}
      + {{(BASE_HI_W - 1) {1'b0}}, base_carry_reg};
  assign buffer_base = {base_hi, base_lo_reg};
  assign load_step = {1'b0, buffer_base[STEP_W-1:0]} + {1'b0, stride_words};

  // Cut the burst at 16 words, the 4 KB page and the row end
  assign page_room = PAGE_WORDS - {1'b0, off_reg};
  assign left_cut = (left_reg < {{(ROW_WORDS_W - 5) {1'b0}}, BURST_MAX}) ? left_reg[4:0] : BURST_MAX;
  assign room_cut = (page_room < {{(OFF_W - 4) {1'b0}}, BURST_MAX}) ? page_room[4:0] : BURST_MAX;
  assign count = (left_cut < room_cut) ? left_cut : room_cut;
  assign row_end = (left_reg == {{(ROW_WORDS_W - 5) {1'b0}}, count});
  assign frame_end = row_end && (rows_left_reg == LAST_ROW);
  assign row_step = {1'b0, row_lo_reg} + {1'b0, stride_words};
  assign off_sum = {1'b0, off_reg} + {3'b000, count};

  // Step only into an empty head and never in the cycle after a step, so the
  // page and row increments, registered a cycle late, are always current
  assign fill = active_reg && !settle_reg && !head_valid_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      active_reg <= 1'b0;
      settle_reg <= 1'b0;
    end else begin
      settle_reg <= load_reg || fill;
      if (load_reg) begin
        active_reg <= 1'b1;
      end else if (fill && frame_end) begin
        active_reg <= 1'b0;
      end
    end
  end

  // Round the row up to whole bus words
  always @(posedge aclk) begin
    if (start) begin
      row_words_reg <= act_width[`DPL_HDR_X_W-1:3] + {{(ROW_WORDS_W - 1) {1'b0}}, act_width[2]};
    end
  end

  // Increment the page and the row a cycle behind
  always @(posedge aclk) begin
    page_next_reg   <= page_reg + 1'b1;
    row_hi_next_reg <= row_hi_reg + {{(ROW_HI_W - 1) {1'b0}}, row_carry_reg};
  end

  // Load the buffer's first row, then step past each burst
  always @(posedge aclk) begin
    if (load_reg) begin
      {page_reg, off_reg} <= buffer_base;
      row_hi_reg          <= buffer_base[WORD_ADDR_W-1:STEP_W];
      row_lo_reg          <= load_step[STEP_W-1:0];
      row_carry_reg       <= load_step[STEP_W];
      left_reg            <= row_words_reg;
      rows_left_reg       <= act_height;
    end else if (fill) begin
      if (row_end) begin
        {page_reg, off_reg} <= {row_hi_next_reg, row_lo_reg};
        row_hi_reg          <= row_hi_next_reg;
        row_lo_reg          <= row_step[STEP_W-1:0];
        row_carry_reg       <= row_step[STEP_W];
        left_reg            <= row_words_reg;
        rows_left_reg       <= rows_left_reg - 1'b1;
      end else begin
        off_reg  <= off_sum[OFF_W-1:0];
        page_reg <= off_sum[OFF_W] ? page_next_reg : page_reg;
        left_reg <= left_reg - {{(ROW_WORDS_W - 5) {1'b0}}, count};
      end
    end
  end

  // Hold the burst until it is taken
  always @(posedge aclk) begin
    if (!aresetn) begin
      head_valid_reg <= 1'b0;
    end else if (fill) begin
      head_valid_reg <= 1'b1;
    end else if (burst_next) begin
      head_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (fill) begin
      head_addr_reg      <= {page_reg, off_reg};
      head_words_reg     <= count;
      head_row_end_reg   <= row_end;
      head_frame_end_reg <= frame_end;
    end
  end

  assign burst_valid     = head_valid_reg;
  assign burst_addr      = head_addr_reg;
  assign burst_words     = head_words_reg;
  assign burst_row_end   = head_row_end_reg;
  assign burst_half      = head_row_end_reg && act_width[2];
  assign burst_frame_end = head_frame_end_reg;
  assign row_words       = row_words_reg;

endmodule
