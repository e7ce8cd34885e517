// Polarization descriptors

`include "dpl_defs.vh"

module dpl_pol (
    input  wire                              aclk,
    input  wire                              aresetn,
    input  wire [                      17:0] act_pol_floor,
    input  wire                              s_valid,
    input  wire                              s_sof,
    input  wire                              s_eol,
    input  wire                              s_eof,
    input  wire [            `DPL_LANES-1:0] s_mask,
    input  wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s0,
    input  wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s1,
    input  wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s2,
    input  wire [            `DPL_LANES-1:0] s_sat,
    input  wire [            `DPL_LANES-1:0] s_pad,
    output wire                              m_valid,
    output wire                              m_sof,
    output wire                              m_eol,
    output wire                              m_eof,
    output wire [            `DPL_LANES-1:0] m_mask,
    output wire [ `DPL_LANES*`DPL_STK_W-1:0] m_s0,
    output wire [ `DPL_LANES*`DPL_STK_W-1:0] m_s1,
    output wire [ `DPL_LANES*`DPL_STK_W-1:0] m_s2,
    output wire [`DPL_LANES*`DPL_DOLP_W-1:0] m_dolp,
    output wire [`DPL_LANES*`DPL_AOLP_W-1:0] m_aolp,
    output wire [            `DPL_LANES-1:0] m_sat,
    output wire [            `DPL_LANES-1:0] m_pad,
    output wire [            `DPL_LANES-1:0] m_clamp,
    output wire [            `DPL_LANES-1:0] m_floor
);

  localparam LANES = `DPL_LANES;
  localparam STK_W = `DPL_STK_W;
  localparam DOLP_W = `DPL_DOLP_W;
  localparam AOLP_W = `DPL_AOLP_W;

  // CORDIC iterations, from the fixed-point study, and the lane latency
  localparam ITER = 15;
  localparam LATENCY = ITER + 8;
  localparam CTRL_W = LANES + 4;

  // Beat control, delayed to match the lanes
  reg [CTRL_W-1:0] ctrl_reg[0:LATENCY-1];

  integer k;
  always @(posedge aclk) begin
    if (!aresetn) begin
      for (k = 0; k < LATENCY; k = k + 1) begin
        ctrl_reg[k] <= {CTRL_W{1'b0}};
      end
    end else begin
      ctrl_reg[0] <= {s_mask, s_eof, s_eol, s_sof, s_valid};
      for (k = 1; k < LATENCY; k = k + 1) begin
        ctrl_reg[k] <= ctrl_reg[k-1];
      end
    end
  end

  assign {m_mask, m_eof, m_eol, m_sof, m_valid} = ctrl_reg[LATENCY-1];

  // Lanes
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      dpl_pol_lane #(
          .ITER(ITER)
      ) u_lane (
          .aclk         (aclk),
          .act_pol_floor(act_pol_floor),
          .s_s0         (s_s0[STK_W*l+:STK_W]),
          .s_s1         (s_s1[STK_W*l+:STK_W]),
          .s_s2         (s_s2[STK_W*l+:STK_W]),
          .s_sat        (s_sat[l]),
          .s_pad        (s_pad[l]),
          .m_s0         (m_s0[STK_W*l+:STK_W]),
          .m_s1         (m_s1[STK_W*l+:STK_W]),
          .m_s2         (m_s2[STK_W*l+:STK_W]),
          .m_dolp       (m_dolp[DOLP_W*l+:DOLP_W]),
          .m_aolp       (m_aolp[AOLP_W*l+:AOLP_W]),
          .m_clamp      (m_clamp[l]),
          .m_floor      (m_floor[l]),
          .m_sat        (m_sat[l]),
          .m_pad        (m_pad[l])
      );
    end
  endgenerate

endmodule
