// Calibrated Stokes parameters

`include "dpl_defs.vh"

module dpl_cal (
    input  wire                               aclk,
    input  wire                               aresetn,
    input  wire [               `DPL_X_W-1:0] act_width,
    input  wire [               `DPL_X_W-1:0] act_x0,
    input  wire [               `DPL_Y_W-2:0] act_y0,
    input  wire                               act_half,
    input  wire [                        5:0] act_cal_knots_x,
    input  wire [                        5:0] act_cal_knots_y,
    input  wire [                        8:0] act_cal_spacing,
    input  wire                               act_cal_bank,
    input  wire                               act_cal_bypass,
    input  wire                               frame_start,
    input  wire                               cal_wr_en,
    input  wire                               cal_wr_bank,
    input  wire [        `DPL_KNOT_IDX_W-1:0] cal_wr_knot,
    input  wire [            `DPL_KNOT_W-1:0] cal_wr_data,
    input  wire                               s_valid,
    input  wire                               s_sof,
    input  wire                               s_eol,
    input  wire                               s_eof,
    input  wire [             `DPL_LANES-1:0] s_mask,
    input  wire [`DPL_LANES*4*`DPL_INT_W-1:0] s_int,
    input  wire [             `DPL_LANES-1:0] s_sat,
    input  wire [             `DPL_LANES-1:0] s_pad,
    output wire                               m_valid,
    output wire                               m_sof,
    output wire                               m_eol,
    output wire                               m_eof,
    output wire [             `DPL_LANES-1:0] m_mask,
    output wire [  `DPL_LANES*`DPL_STK_W-1:0] m_s0,
    output wire [  `DPL_LANES*`DPL_STK_W-1:0] m_s1,
    output wire [  `DPL_LANES*`DPL_STK_W-1:0] m_s2,
    output wire [             `DPL_LANES-1:0] m_sat,
    output wire [             `DPL_LANES-1:0] m_pad
);

  localparam LANES = `DPL_LANES;
  localparam INT_W = `DPL_INT_W;
  localparam STK_W = `DPL_STK_W;
  localparam COEFS = 12;
  localparam MATRIX_W = COEFS * `DPL_COEF_W;
  localparam PIXEL_W = 4 * INT_W;

  // Input register, the matrix step, then five stages in the lanes
  localparam DELAY = 7;
  localparam FLAGS_W = 4 + 3 * LANES;

  // Segments in flight between the generator and the stepper
  localparam SEGMENTS = 6;
  localparam ACC_W = 28;
  localparam STEP_W = 23;
  localparam STEP3_W = STEP_W + 2;
  localparam BEAT_W = 11;

  wire                      segment_push;
  wire                      segment_pop;
  wire                      segment_first;
  wire [        BEAT_W-1:0] segment_begin;
  wire [         LANES-1:0] segment_lanes;
  wire [   COEFS*ACC_W-1:0] segment_seed;
  wire [  COEFS*STEP_W-1:0] segment_step;
  wire [ COEFS*STEP3_W-1:0] segment_step3;
  wire [LANES*MATRIX_W-1:0] matrix;
  reg  [ LANES*PIXEL_W-1:0] int_reg;
  reg  [ LANES*PIXEL_W-1:0] int_step_reg;
  reg  [       FLAGS_W-1:0] flags_reg     [0:DELAY-1];
  wire [       FLAGS_W-1:0] flags_in;
  wire                      step_valid;
  wire                      step_eol;

  // Segments of the calibration grid along each line
  dpl_cal_segment #(
      .CREDITS(SEGMENTS),
      .COEFS  (COEFS),
      .ACC_W  (ACC_W),
      .STEP_W (STEP_W),
      .BEAT_W (BEAT_W)
  ) u_segment (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .act_width      (act_width),
      .act_x0         (act_x0),
      .act_y0         (act_y0),
      .act_half       (act_half),
      .act_cal_knots_x(act_cal_knots_x),
      .act_cal_knots_y(act_cal_knots_y),
      .act_cal_spacing(act_cal_spacing),
      .act_cal_bank   (act_cal_bank),
      .act_cal_bypass (act_cal_bypass),
      .frame_start    (frame_start),
      .cal_wr_en      (cal_wr_en),
      .cal_wr_bank    (cal_wr_bank),
      .cal_wr_knot    (cal_wr_knot),
      .cal_wr_data    (cal_wr_data),
      .segment_pop    (segment_pop),
      .segment_push   (segment_push),
      .segment_first  (segment_first),
      .segment_begin  (segment_begin),
      .segment_lanes  (segment_lanes),
      .segment_seed   (segment_seed),
      .segment_step   (segment_step),
      .segment_step3  (segment_step3)
  );

  // Per-pixel matrix, stepped from the registered beat so that the input
  // valid does not fan out to every accumulator
  assign step_valid = flags_reg[0][FLAGS_W-1];
  assign step_eol   = flags_reg[0][FLAGS_W-3];

  dpl_cal_step #(
      .DEPTH (SEGMENTS),
      .COEFS (COEFS),
      .ACC_W (ACC_W),
      .STEP_W(STEP_W),
      .BEAT_W(BEAT_W)
  ) u_step (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .frame_start  (frame_start),
      .s_valid      (step_valid),
      .s_eol        (step_eol),
      .segment_push (segment_push),
      .segment_first(segment_first),
      .segment_begin(segment_begin),
      .segment_lanes(segment_lanes),
      .segment_seed (segment_seed),
      .segment_step (segment_step),
      .segment_step3(segment_step3),
      .segment_pop  (segment_pop),
      .m_matrix     (matrix)
  );

  // Register the intensities, zero for pad and empty lanes
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire keep;

      assign keep = s_mask[l] && !s_pad[l];

      always @(posedge aclk) begin
        int_reg[l*PIXEL_W+:PIXEL_W]      <= keep ? s_int[l*PIXEL_W+:PIXEL_W] : {PIXEL_W{1'b0}};
        int_step_reg[l*PIXEL_W+:PIXEL_W] <= int_reg[l*PIXEL_W+:PIXEL_W];
      end

      dpl_cal_lane u_lane (
          .aclk   (aclk),
          .in_int (int_step_reg[l*PIXEL_W+:PIXEL_W]),
          .in_coef(matrix[l*MATRIX_W+:MATRIX_W]),
          .out_s0 (m_s0[l*STK_W+:STK_W]),
          .out_s1 (m_s1[l*STK_W+:STK_W]),
          .out_s2 (m_s2[l*STK_W+:STK_W])
      );
    end
  endgenerate

  // Delay the beat flags with the lanes
  assign flags_in = {s_valid, s_sof, s_eol, s_eof, s_mask, s_sat, s_pad};

  integer stage;
  always @(posedge aclk) begin
    if (!aresetn) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) begin
        flags_reg[stage] <= {FLAGS_W{1'b0}};
      end
    end else begin
      flags_reg[0] <= s_valid ? flags_in : {FLAGS_W{1'b0}};
      for (stage = 1; stage < DELAY; stage = stage + 1) begin
        flags_reg[stage] <= flags_reg[stage-1];
      end
    end
  end

  assign {m_valid, m_sof, m_eol, m_eof, m_mask, m_sat, m_pad} = flags_reg[DELAY-1];

endmodule
