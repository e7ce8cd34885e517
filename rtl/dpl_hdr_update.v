// HDR state update and output pixels

`include "dpl_hdr_defs.vh"

module dpl_hdr_update (
    input wire aclk,
    input wire aresetn,

    // Frame tags and active settings
    input wire [                   1:0] frame_expo,
    input wire                          frame_pass,
    input wire [   `DPL_HDR_CONF_W-1:0] act_cmax,
    input wire [`DPL_HDR_WEIGHTS_W-1:0] act_weight,
    input wire [  `DPL_HDR_SHIFT_W-1:0] act_out_shift,
    input wire                          act_out_wide,

    // Decided samples from the motion unit
    input wire                       s_valid,
    input wire                       s_sof,
    input wire                       s_eol,
    input wire                       s_eof,
    input wire                       s_pad,
    input wire [`DPL_HDR_DECS_W-1:0] s_decided,

    // Output pixels and new state, one bundle
    output wire                             m_valid,
    output wire                             m_sof,
    output wire                             m_eol,
    output wire                             m_eof,
    output wire [       `DPL_HDR_OUT_W-1:0] m_pixels,
    output wire [`DPL_HDR_STATE_BEAT_W-1:0] m_state
);

  localparam LANES = `DPL_HDR_LANES;
  localparam STAGES = `DPL_HDR_UPDATE_LATENCY;
  localparam TABLE_W = `DPL_HDR_LEVELS * `DPL_HDR_WEIGHT_W;
  localparam FLAGS_W = 3;

  reg  [          STAGES-1:0] valid_reg;
  reg  [         FLAGS_W-1:0] flags_reg   [0:STAGES-1];
  reg  [         TABLE_W-1:0] weights_reg;
  reg  [ `DPL_HDR_CONF_W-1:0] cmax_reg;
  reg  [`DPL_HDR_SHIFT_W-1:0] shift_reg;
  reg                         wide_reg;
  wire [          STAGES-1:0] stage_valid;
  wire                        keep;

  assign stage_valid = {valid_reg[STAGES-2:0], s_valid};

  // Copy the frame's settings and pick the weight table of its exposure. They
  // are steady for a whole frame, and these registers settle long before the
  // frame's first beat arrives.
  always @(posedge aclk) begin
    cmax_reg  <= act_cmax;
    shift_reg <= act_out_shift;
    wide_reg  <= act_out_wide;
    case (frame_expo)
      2'd0:    weights_reg <= act_weight[0*TABLE_W+:TABLE_W];
      2'd1:    weights_reg <= act_weight[1*TABLE_W+:TABLE_W];
      2'd2:    weights_reg <= act_weight[2*TABLE_W+:TABLE_W];
      default: weights_reg <= act_weight[3*TABLE_W+:TABLE_W];
    endcase
  end

  // Beat valid and flags along the pipeline
  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= stage_valid;
    end
  end

  always @(posedge aclk) begin
    if (s_valid) begin
      flags_reg[0] <= {s_eof, s_eol, s_sof};
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_flags
      always @(posedge aclk) begin
        if (valid_reg[stage-1]) begin
          flags_reg[stage] <= flags_reg[stage-1];
        end
      end
    end
  endgenerate

  // Pads and every pixel of a pass frame keep their state
  assign keep = s_pad || frame_pass;

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      dpl_hdr_update_lane u_lane (
          .aclk        (aclk),
          .load_in     (stage_valid[0]),
          .load_product(stage_valid[1]),
          .load_partial(stage_valid[2]),
          .load_delta  (stage_valid[3]),
          .load_state  (stage_valid[4]),
          .load_out    (stage_valid[5]),
          .keep        (keep),
          .weights     (weights_reg),
          .cmax        (cmax_reg),
          .out_shift   (shift_reg),
          .out_wide    (wide_reg),
          .decided     (s_decided[lane*`DPL_HDR_DEC_W+:`DPL_HDR_DEC_W]),
          .pixel       (m_pixels[lane*`DPL_HDR_OUT_PIX_W+:`DPL_HDR_OUT_PIX_W]),
          .state       (m_state[lane*`DPL_HDR_STATE_W+:`DPL_HDR_STATE_W])
      );
    end
  endgenerate

  assign m_valid = valid_reg[STAGES-1];
  assign m_sof   = flags_reg[STAGES-1][0];
  assign m_eol   = flags_reg[STAGES-1][1];
  assign m_eof   = flags_reg[STAGES-1][2];

endmodule
