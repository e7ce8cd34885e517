// HDR sample normalization

`include "dpl_hdr_defs.vh"

module dpl_hdr_norm (
    input wire aclk,
    input wire aresetn,

    // Frame tag and active settings
    input wire [                  1:0] frame_expo,
    input wire [ `DPL_HDR_GAINS_W-1:0] act_gain,
    input wire [`DPL_HDR_NOISES_W-1:0] act_noise,

    // Beats from the front end
    input wire                        s_valid,
    input wire                        s_sof,
    input wire                        s_eol,
    input wire                        s_eof,
    input wire                        s_pad,
    input wire [`DPL_HDR_CELLS_W-1:0] s_cells,

    // State of the beat, read in the cycle of the pop
    output wire                             state_pop,
    input  wire [`DPL_HDR_STATE_BEAT_W-1:0] state_data,

    // Samples to the motion unit
    output wire                       m_valid,
    output wire                       m_sof,
    output wire                       m_eol,
    output wire                       m_eof,
    output wire                       m_pad,
    output wire [`DPL_HDR_SMPS_W-1:0] m_samples
);

  localparam LANES = `DPL_HDR_LANES;
  localparam STAGES = `DPL_HDR_NORM_LATENCY;
  localparam GAIN_W = `DPL_HDR_GAIN_W;
  localparam FLAGS_W = 4;

  reg  [ STAGES-1:0] valid_reg;
  reg  [FLAGS_W-1:0] flags_reg   [0:STAGES-1];
  reg  [ GAIN_W-1:0] gain_reg;
  wire [ STAGES-1:0] stage_valid;

  // Pop the state with every beat
  assign state_pop   = s_valid;
  assign stage_valid = {valid_reg[STAGES-2:0], s_valid};

  // Pick the gain of the frame's exposure. The tag is steady for a whole frame,
  // and the register settles long before the frame's first beat arrives.
  always @(posedge aclk) begin
    case (frame_expo)
      2'd0:    gain_reg <= act_gain[0*GAIN_W+:GAIN_W];
      2'd1:    gain_reg <= act_gain[1*GAIN_W+:GAIN_W];
      2'd2:    gain_reg <= act_gain[2*GAIN_W+:GAIN_W];
      default: gain_reg <= act_gain[3*GAIN_W+:GAIN_W];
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
      flags_reg[0] <= {s_pad, s_eof, s_eol, s_sof};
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

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      dpl_hdr_norm_lane u_lane (
          .aclk        (aclk),
          .load_in     (stage_valid[0]),
          .load_product(stage_valid[1]),
          .load_round  (stage_valid[2]),
          .load_out    (stage_valid[3]),
          .gain        (gain_reg),
          .noise_levels(act_noise),
          .pad         (s_pad),
          .cell_data   (s_cells[lane*`DPL_HDR_CELL_W+:`DPL_HDR_CELL_W]),
          .state       (state_data[lane*`DPL_HDR_STATE_W+:`DPL_HDR_STATE_W]),
          .sample      (m_samples[lane*`DPL_HDR_SMP_W+:`DPL_HDR_SMP_W])
      );
    end
  endgenerate

  assign m_valid = valid_reg[STAGES-1];
  assign m_sof   = flags_reg[STAGES-1][0];
  assign m_eol   = flags_reg[STAGES-1][1];
  assign m_eof   = flags_reg[STAGES-1][2];
  assign m_pad   = flags_reg[STAGES-1][3];

endmodule
