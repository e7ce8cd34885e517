// HDR sample conditioning

`include "dpl_hdr_defs.vh"
`include "dpl_hdr_regs.vh"

module dpl_hdr_fe_cond (
    input  wire                         aclk,
    input  wire                         aresetn,
    input  wire [                  1:0] act_bits,
    input  wire [   `DPL_HDR_PIX_W-1:0] act_clip,
    input  wire [`DPL_HDR_BLACKS_W-1:0] act_black,
    input  wire                         s_valid,
    input  wire                         s_sof,
    input  wire                         s_eol,
    input  wire                         s_eof,
    input  wire                         s_pad,
    input  wire                         s_row_odd,
    input  wire [                 63:0] s_data,
    output reg                          m_valid,
    output reg                          m_sof,
    output reg                          m_eol,
    output reg                          m_eof,
    output reg                          m_pad,
    output reg  [ `DPL_HDR_CELLS_W-1:0] m_cells
);

  localparam LANES = `DPL_HDR_LANES;
  localparam RAW_W = `DPL_HDR_RAW_W;
  localparam PIX_W = `DPL_HDR_PIX_W;
  localparam LEVEL_W = `DPL_HDR_LEVEL_W;
  localparam CELL_W = `DPL_HDR_CELL_W;
  localparam BLACK_W = `DPL_HDR_BLACK_W;

  // Full-scale code of the input width
  reg [PIX_W-1:0] full_scale;

  always @(*) begin
    case (act_bits)
      `DPL_HDR_REG_FORMAT_BITS_8:  full_scale = 12'd255;
      `DPL_HDR_REG_FORMAT_BITS_10: full_scale = 12'd1023;
      default:                     full_scale = 12'd4095;
    endcase
  end

  // Condition each lane. A beat starts at an even column, so the lane number
  // gives the column parity.
  wire [LANES*CELL_W-1:0] cells;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam COLUMN_ODD = lane % 2;

      wire [1:0] phase = {s_row_odd, COLUMN_ODD[0]};
      wire [BLACK_W-1:0] black = act_black[phase*BLACK_W+:BLACK_W];
      wire [RAW_W-1:0] raw = s_data[lane*RAW_W+:RAW_W];

      // Clamp at full scale, with the clip compare and the black level
      // subtraction done for both candidates at once
      wire saturated = (raw >= {{(RAW_W - PIX_W) {1'b0}}, full_scale});
      wire [PIX_W-1:LEVEL_W] code = saturated ? full_scale[PIX_W-1:LEVEL_W] : raw[PIX_W-1:LEVEL_W];
      wire clipped = saturated ? (full_scale >= act_clip) : (raw[PIX_W-1:0] >= act_clip);
      wire [PIX_W:0] below_full = {1'b0, raw[PIX_W-1:0]} - {1'b0, black};
      wire [PIX_W:0] at_full = {1'b0, full_scale} - {1'b0, black};
      wire [PIX_W:0] difference = saturated ? at_full : below_full;
      wire [PIX_W-1:0] lifted = difference[PIX_W] ? {PIX_W{1'b0}} : difference[PIX_W-1:0];

      // Align to 12 bits
      reg [PIX_W-1:0] sample;
      reg [LEVEL_W-1:0] level;

      always @(*) begin
        case (act_bits)
          `DPL_HDR_REG_FORMAT_BITS_8: begin
            sample = {lifted[PIX_W-5:0], 4'd0};
            level  = code[7:4];
          end
          `DPL_HDR_REG_FORMAT_BITS_10: begin
            sample = {lifted[PIX_W-3:0], 2'd0};
            level  = code[9:6];
          end
          default: begin
            sample = lifted;
            level  = code[11:8];
          end
        endcase
      end

      assign cells[lane*CELL_W+:CELL_W] = s_pad ? {CELL_W{1'b0}} : {clipped, level, sample};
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
      m_sof   <= s_sof;
      m_eol   <= s_eol;
      m_eof   <= s_eof;
      m_pad   <= s_pad;
      m_cells <= cells;
    end
  end

endmodule
