// Defect correction

`include "dpl_defs.vh"

module dpl_fe_dpc (
    input  wire                             aclk,
    input  wire                             aresetn,
    input  wire                             act_dpc_static,
    input  wire                             act_dpc_dynamic,
    input  wire [           `DPL_PIX_W-1:0] act_dpc_hot,
    input  wire [           `DPL_PIX_W-1:0] act_dpc_cold,
    input  wire                             s_valid,
    input  wire                             s_sof,
    input  wire                             s_eol,
    input  wire                             s_eof,
    input  wire [`DPL_LANES*`DPL_PIX_W-1:0] s_data,
    input  wire [           `DPL_LANES-1:0] s_sat,
    input  wire [           `DPL_LANES-1:0] s_pad,
    input  wire [           `DPL_LANES-1:0] s_defect,
    // Only the even offsets of each lane's window are read, without their
    // defect flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   5*8*(`DPL_PIX_W+3)-1:0] s_window,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                             m_valid,
    output reg                              m_sof,
    output reg                              m_eol,
    output reg                              m_eof,
    output wire [`DPL_LANES*`DPL_PIX_W-1:0] m_data,
    output wire [           `DPL_LANES-1:0] m_sat,
    output reg  [           `DPL_LANES-1:0] m_pad
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;
  localparam ENTRY_W = PIX_W + 3;
  localparam COLUMNS = 2 * LANES;
  localparam STAGES = 4;
  localparam NEIGHBORS = 8;

  // Stage valids
  reg [STAGES-1:0] valid_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[STAGES-1];

  wire    [STAGES-1:0] stage_en = {valid_reg[STAGES-2:0], s_valid};

  // Beat flags along the pipeline
  reg     [       2:0] frame_flags_reg                             [0:STAGES-1];
  reg     [ LANES-1:0] pad_reg                                     [0:STAGES-1];
  integer              stage;

  always @(posedge aclk) begin
    if (s_valid) begin
      frame_flags_reg[0] <= {s_sof, s_eol, s_eof};
      pad_reg[0]         <= s_pad;
    end
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      if (valid_reg[stage-1]) begin
        frame_flags_reg[stage] <= frame_flags_reg[stage-1];
        pad_reg[stage]         <= pad_reg[stage-1];
      end
    end
  end

  always @(*) begin
    {m_sof, m_eol, m_eof} = frame_flags_reg[STAGES-1];
    m_pad = pad_reg[STAGES-1];
  end

  // Same-orientation neighbors of each lane, offsets 0 and 2 in both axes
  genvar lane;
  genvar neighbor;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [NEIGHBORS*PIX_W-1:0] neighbor_value;
      wire [      NEIGHBORS-1:0] neighbor_sat;
      wire [      NEIGHBORS-1:0] neighbor_pad;

      for (neighbor = 0; neighbor < NEIGHBORS; neighbor = neighbor + 1) begin : g_neighbor
        localparam SPOT = (neighbor < 4) ? neighbor : neighbor + 1;
        localparam ROW = 2 * (SPOT / 3);
        localparam COLUMN = lane + 2 * (SPOT % 3);
        localparam BASE = (ROW * COLUMNS + COLUMN) * ENTRY_W;
        assign neighbor_value[neighbor*PIX_W+:PIX_W] = s_window[BASE+:PIX_W];
        assign neighbor_sat[neighbor] = s_window[BASE+PIX_W];
        assign neighbor_pad[neighbor] = s_window[BASE+PIX_W+1];
      end

      dpl_fe_dpc_lane u_lane (
          .aclk          (aclk),
          .stage_en      (stage_en),
          .static_en     (act_dpc_static),
          .dynamic_en    (act_dpc_dynamic),
          .hot           (act_dpc_hot),
          .cold          (act_dpc_cold),
          .center_value  (s_data[lane*PIX_W+:PIX_W]),
          .center_sat    (s_sat[lane]),
          .center_pad    (s_pad[lane]),
          .center_defect (s_defect[lane]),
          .neighbor_value(neighbor_value),
          .neighbor_sat  (neighbor_sat),
          .neighbor_pad  (neighbor_pad),
          .m_value       (m_data[lane*PIX_W+:PIX_W]),
          .m_sat         (m_sat[lane])
      );
    end
  endgenerate

endmodule
