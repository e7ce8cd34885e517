// Calibration matrix stepper

`include "dpl_defs.vh"

module dpl_cal_step #(
    parameter DEPTH  = 6,
    parameter COEFS  = 12,
    parameter ACC_W  = 28,
    parameter STEP_W = 23,
    parameter BEAT_W = 11
) (
    input  wire                                    aclk,
    input  wire                                    aresetn,
    input  wire                                    frame_start,
    input  wire                                    s_valid,
    input  wire                                    s_eol,
    input  wire                                    segment_push,
    input  wire                                    segment_first,
    input  wire [                      BEAT_W-1:0] segment_begin,
    input  wire [                  `DPL_LANES-1:0] segment_lanes,
    input  wire [                 COEFS*ACC_W-1:0] segment_seed,
    input  wire [                COEFS*STEP_W-1:0] segment_step,
    input  wire [            COEFS*(STEP_W+2)-1:0] segment_step3,
    output wire                                    segment_pop,
    output wire [`DPL_LANES*COEFS*`DPL_COEF_W-1:0] m_matrix
);

  localparam LANES = `DPL_LANES;
  localparam COEF_W = `DPL_COEF_W;
  localparam STEP3_W = STEP_W + 2;
  localparam ENTRY_W = 1 + BEAT_W + LANES + COEFS * (ACC_W + STEP_W);
  localparam TRIPLE_W = COEFS * STEP3_W;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam ACC_SHIFT = 10;
  localparam [PTR_W-1:0] LAST_PTR = DEPTH - 1;

  // Segment queue. The triple steps sit in an array of their own, so that
  // neither array of flops passes the 4,096 bits above which synthesis
  // wants a memory macro.
  reg  [ ENTRY_W-1:0] entry_reg       [0:DEPTH-1];
  reg  [TRIPLE_W-1:0] triple_reg      [0:DEPTH-1];
  reg  [   PTR_W-1:0] wr_ptr_reg;
  reg  [   PTR_W-1:0] rd_ptr_reg;
  reg  [ COUNT_W-1:0] count_reg;
  reg  [ ENTRY_W-1:0] front;
  reg  [TRIPLE_W-1:0] front_triple;
  wire                front_valid;
  wire                front_first;

  // First segment of the next line, and the next segment within the line
  reg                 start_due_reg;
  reg                 start_valid_reg;
  reg                 head_valid_reg;
  reg  [  BEAT_W-1:0] head_begin_reg;
  reg  [   LANES-1:0] head_lanes_reg;
  reg                 head_match_reg;
  wire                start_load;
  wire                start_take;
  wire                head_load;
  wire                head_valid_next;
  wire [  BEAT_W-1:0] head_begin_next;

  // Line position
  reg  [  BEAT_W-1:0] beat_reg;
  wire [  BEAT_W-1:0] beat_next;
  wire                line_end;
  wire                crossing;

  // Queue the segments
  always @(posedge aclk) begin
    if (segment_push) begin
      entry_reg[wr_ptr_reg] <= {
        segment_first, segment_begin, segment_lanes, segment_seed, segment_step
      };
      triple_reg[wr_ptr_reg] <= segment_step3;
    end
  end

  // Select the oldest entry without reading past the array
  integer index;
  always @(*) begin
    front = {ENTRY_W{1'b0}};
    front_triple = {TRIPLE_W{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (rd_ptr_reg == index[PTR_W-1:0]) begin
        front = entry_reg[index];
        front_triple = triple_reg[index];
      end
    end
  end

  assign front_valid = (count_reg != {COUNT_W{1'b0}});
  assign front_first = front[ENTRY_W-1];
  assign line_end = s_valid && s_eol;

  // A line's first segment waits aside for the end of the line before it.
  // The segments behind it are held back until then, so none of them can
  // match a beat of the earlier line.
  assign start_load = front_valid && front_first && (!start_valid_reg || line_end);
  assign start_take = start_load && start_due_reg;
  assign head_load   = front_valid && !front_first && !start_due_reg
      && (!start_valid_reg || line_end) && (!head_valid_reg || crossing);
  assign segment_pop = start_load || head_load;

  always @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (segment_push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (segment_pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, segment_push}
          - {{(COUNT_W - 1) {1'b0}}, segment_pop};
    end
  end

  // Send the frame's first segment straight to the stepper
  always @(posedge aclk) begin
    if (!aresetn) begin
      start_due_reg   <= 1'b0;
      start_valid_reg <= 1'b0;
    end else if (frame_start) begin
      start_due_reg   <= 1'b1;
      start_valid_reg <= 1'b0;
    end else begin
      if (start_take) begin
        start_due_reg <= 1'b0;
      end
      if (start_load && !start_due_reg) begin
        start_valid_reg <= 1'b1;
      end else if (line_end) begin
        start_valid_reg <= 1'b0;
      end
    end
  end

  // Count beats within the line
  assign beat_next = !s_valid ? beat_reg : s_eol ? {BEAT_W{1'b0}} : beat_reg + 1'b1;

  always @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      beat_reg <= beat_next;
    end
  end

  // Compare the head with the next beat a cycle ahead
  assign head_valid_next = head_load || (head_valid_reg && !crossing);
  assign head_begin_next = head_load ? front[ENTRY_W-2-:BEAT_W] : head_begin_reg;

  always @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      head_valid_reg <= 1'b0;
      head_match_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
      head_match_reg <= head_valid_next && (head_begin_next == beat_next);
    end
  end

  always @(posedge aclk) begin
    if (head_load) begin
      head_begin_reg <= front[ENTRY_W-2-:BEAT_W];
      head_lanes_reg <= front[ENTRY_W-BEAT_W-2-:LANES];
    end
  end

  assign crossing = s_valid && head_match_reg;

  // Step the matrix of every coefficient
  genvar c;
  genvar l;
  generate
    for (c = 0; c < COEFS; c = c + 1) begin : g_coef
      reg signed  [  ACC_W-1:0] start_seed_reg;
      reg signed  [ STEP_W-1:0] start_step_reg;
      reg signed  [STEP3_W-1:0] start_step3_reg;
      reg         [ COEF_W-1:0] head_coef_reg   [0:LANES-1];
      reg signed  [  ACC_W-1:0] head_next_reg;
      reg signed  [ STEP_W-1:0] head_step_reg;
      reg signed  [STEP3_W-1:0] head_step3_reg;
      reg signed  [  ACC_W-1:0] acc_reg;
      reg signed  [ STEP_W-1:0] step_reg;
      reg signed  [STEP3_W-1:0] step3_reg;
      wire signed [  ACC_W-1:0] front_seed;
      wire signed [ STEP_W-1:0] front_step;
      wire signed [STEP3_W-1:0] front_step3;
      wire signed [  ACC_W-1:0] front_next;
      // Only the coefficient bits of the lane sums are kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [  ACC_W-1:0] front_lane1;
      wire signed [  ACC_W-1:0] front_lane2;
      wire signed [  ACC_W-1:0] front_lane3;
      /* verilator lint_on UNUSEDSIGNAL */

      assign front_seed = $signed(front[COEFS*STEP_W+c*ACC_W+:ACC_W]);
      assign front_step = $signed(front[c*STEP_W+:STEP_W]);
      assign front_step3 = $signed(front_triple[c*STEP3_W+:STEP3_W]);

      // Every lane of the head segment, and its next beat, ready before it
      // matches. The head can match in the cycle after it loads, so the
      // sums are taken from the queue and not from the head registers.
      assign front_lane1 = front_seed + $signed(
          {{(ACC_W - STEP_W) {front_step[STEP_W-1]}}, front_step}
      );
      assign front_lane2 = front_seed + $signed(
          {{(ACC_W - STEP_W - 1) {front_step[STEP_W-1]}}, front_step, 1'b0}
      );
      assign front_lane3 = front_seed + $signed(
          {{(ACC_W - STEP3_W) {front_step3[STEP3_W-1]}}, front_step3}
      );
      assign front_next = front_seed + $signed(
          {{(ACC_W - STEP_W - 2) {front_step[STEP_W-1]}}, front_step, 2'b00}
      );

      always @(posedge aclk) begin
        if (start_load && !start_due_reg) begin
          start_seed_reg  <= front_seed;
          start_step_reg  <= front_step;
          start_step3_reg <= front_step3;
        end
        if (head_load) begin
          head_coef_reg[0] <= front_seed[ACC_SHIFT+:COEF_W];
          head_coef_reg[1] <= front_lane1[ACC_SHIFT+:COEF_W];
          head_coef_reg[2] <= front_lane2[ACC_SHIFT+:COEF_W];
          head_coef_reg[3] <= front_lane3[ACC_SHIFT+:COEF_W];
          head_next_reg    <= front_next;
          head_step_reg    <= front_step;
          head_step3_reg   <= front_step3;
        end
      end

      // Advance four lanes, or restart from the segment that begins here.
      // The sum ignores s_valid and the head, which only pick the result,
      // to keep their fan-out off the adder paths.
      always @(posedge aclk) begin
        if (start_take) begin
          acc_reg   <= front_seed;
          step_reg  <= front_step;
          step3_reg <= front_step3;
        end else if (line_end) begin
          acc_reg   <= start_seed_reg;
          step_reg  <= start_step_reg;
          step3_reg <= start_step3_reg;
        end else begin
          if (s_valid) begin
            acc_reg <= head_match_reg ? head_next_reg :
                acc_reg + $signed({{(ACC_W - STEP_W - 2) {step_reg[STEP_W-1]}}, step_reg, 2'b00});
          end
          if (crossing) begin
            step_reg  <= head_step_reg;
            step3_reg <= head_step3_reg;
          end
        end
      end

      // Per-lane coefficient, rounded by the seed's bias. Without a beat the
      // result is not used.
      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        reg         [COEF_W-1:0] coef_reg;
        wire                     take_head;
        wire signed [ ACC_W-1:0] lane_offset;
        // Only the coefficient bits of the sum are kept
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [ ACC_W-1:0] lane_sum;
        /* verilator lint_on UNUSEDSIGNAL */

        assign take_head = head_match_reg && head_lanes_reg[l];

        if (l == 0) begin : g_zero
          assign lane_offset = {ACC_W{1'b0}};
        end else if (l == 1) begin : g_one
          assign lane_offset = $signed({{(ACC_W - STEP_W) {step_reg[STEP_W-1]}}, step_reg});
        end else if (l == 2) begin : g_two
          assign lane_offset = $signed(
              {{(ACC_W - STEP_W - 1) {step_reg[STEP_W-1]}}, step_reg, 1'b0}
          );
        end else begin : g_three
          assign lane_offset = $signed({{(ACC_W - STEP3_W) {step3_reg[STEP3_W-1]}}, step3_reg});
        end

        assign lane_sum = acc_reg + lane_offset;

        always @(posedge aclk) begin
          coef_reg <= take_head ? head_coef_reg[l] : lane_sum[ACC_SHIFT+:COEF_W];
        end

        assign m_matrix[(l*COEFS+c)*COEF_W+:COEF_W] = coef_reg;
      end
    end
  endgenerate

endmodule
