// Color-polarization pixel conditioning

`include "dpl_cpd_defs.vh"
`include "dpl_cpd_regs.vh"

module dpl_cpd_fe_cond (
    input  wire                                      aclk,
    input  wire                                      aresetn,
    input  wire [                               1:0] act_bits,
    input  wire [                `DPL_CPD_MAP_W-1:0] act_map,
    input  wire [             `DPL_CPD_BLACKS_W-1:0] act_black,
    input  wire                                      s_valid,
    input  wire                                      s_sof,
    input  wire                                      s_eol,
    input  wire                                      s_eof,
    input  wire                                      s_pad,
    input  wire [                               1:0] s_row,
    input  wire [                              63:0] s_data,
    output reg                                       m_valid,
    output reg                                       m_sof,
    output reg                                       m_eol,
    output reg                                       m_eof,
    output reg  [`DPL_CPD_LANES*`DPL_CPD_CELL_W-1:0] m_pixels
);

  localparam LANES = `DPL_CPD_LANES;
  localparam RAW_W = `DPL_CPD_RAW_W;
  localparam PIX_W = `DPL_CPD_PIX_W;
  localparam CELL_W = `DPL_CPD_CELL_W;
  localparam BLACK_W = `DPL_CPD_BLACK_W;

  // Full-scale code of the input width
  reg [PIX_W-1:0] full_scale;

  always @(*) begin
    case (act_bits)
      `DPL_CPD_REG_FORMAT_BITS_8:  full_scale = 12'd255;
      `DPL_CPD_REG_FORMAT_BITS_10: full_scale = 12'd1023;
      default:                     full_scale = 12'd4095;
    endcase
  end

  // Condition each lane, which is column i of the 4x4 period
  wire [LANES*CELL_W-1:0] cells;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [1:0] COLUMN = lane;

      // Take the quadrant, the two high bits of the channel code
      wire [        1:0] quadrant = act_map[{s_row, COLUMN, 2'b10}+:2];
      reg  [BLACK_W-1:0] black;

      always @(*) begin
        case (quadrant)
          `DPL_CPD_QUAD_R:  black = act_black[0*BLACK_W+:BLACK_W];
          `DPL_CPD_QUAD_GR: black = act_black[1*BLACK_W+:BLACK_W];
          `DPL_CPD_QUAD_GB: black = act_black[2*BLACK_W+:BLACK_W];
          default:          black = act_black[3*BLACK_W+:BLACK_W];
        endcase
      end

      wire [RAW_W-1:0] raw = s_data[lane*RAW_W+:RAW_W];

      // Clamp at full scale, and subtract the black level from both candidates
      // at once to keep the subtraction off the compare
      wire             saturated = (raw >= {{(RAW_W - PIX_W) {1'b0}}, full_scale});
      wire [  PIX_W:0] below_full = {1'b0, raw[PIX_W-1:0]} - {1'b0, black};
      wire [  PIX_W:0] at_full = {1'b0, full_scale} - {1'b0, black};
      wire [  PIX_W:0] difference = saturated ? at_full : below_full;
      wire             clamped = difference[PIX_W];
      wire [PIX_W-1:0] level = clamped ? {PIX_W{1'b0}} : difference[PIX_W-1:0];

      // Scale to 12 bits
      reg  [PIX_W-1:0] scaled;

      always @(*) begin
        case (act_bits)
          `DPL_CPD_REG_FORMAT_BITS_8:  scaled = {level[PIX_W-5:0], 4'd0};
          `DPL_CPD_REG_FORMAT_BITS_10: scaled = {level[PIX_W-3:0], 2'd0};
          default:                     scaled = level;
        endcase
      end

      assign cells[lane*CELL_W+:CELL_W] = s_pad ? {CELL_W{1'b0}} : {clamped, saturated, scaled};
    end
  endgenerate

  // Register the conditioned beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= s_valid;
    end
  end

  always @(posedge aclk) begin
    if (s_valid) begin
      m_sof    <= s_sof;
      m_eol    <= s_eol;
      m_eof    <= s_eof;
      m_pixels <= cells;
    end
  end

endmodule
