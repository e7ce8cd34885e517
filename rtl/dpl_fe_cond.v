// Front-end pixel conditioning

`include "dpl_defs.vh"

module dpl_fe_cond (
    input  wire                             aclk,
    input  wire                             aresetn,
    input  wire [                      1:0] act_bits,
    input  wire [                      7:0] act_layout,
    input  wire [         4*`DPL_PIX_W-1:0] act_black,
    input  wire                             s_valid,
    input  wire                             s_first,
    input  wire                             s_eol,
    input  wire                             s_last,
    input  wire                             s_pad,
    input  wire                             s_row_odd,
    input  wire [                     63:0] s_data,
    output reg                              m_valid,
    output reg                              m_first,
    output reg                              m_eol,
    output reg                              m_last,
    output reg  [`DPL_LANES*`DPL_PIX_W-1:0] m_data,
    output reg  [           `DPL_LANES-1:0] m_sat,
    output reg  [           `DPL_LANES-1:0] m_pad
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;
  localparam RAW_W = `DPL_RAW_W;

  // Beat flags along the pipeline
  reg                   delay_valid_reg;
  reg                   delay_first_reg;
  reg                   delay_eol_reg;
  reg                   delay_last_reg;
  reg                   delay_pad_reg;
  reg                   delay_row_odd_reg;
  reg [           63:0] delay_data_reg;

  reg                   clamp_valid_reg;
  reg                   clamp_first_reg;
  reg                   clamp_eol_reg;
  reg                   clamp_last_reg;
  reg                   clamp_pad_reg;
  reg [LANES*PIX_W-1:0] clamp_value_reg;
  reg [LANES*PIX_W-1:0] clamp_black_reg;
  reg [      LANES-1:0] clamp_sat_reg;

  // Full-scale code of the input width
  reg [      PIX_W-1:0] full_scale;

  always @(*) begin
    case (act_bits)
      `DPL_BITS_8:  full_scale = 12'd255;
      `DPL_BITS_10: full_scale = 12'd1023;
      default:      full_scale = 12'd4095;
    endcase
  end

  // Delay one cycle so the active set of a new frame is loaded
  always @(posedge aclk) begin
    if (!aresetn) begin
      delay_valid_reg <= 1'b0;
    end else begin
      delay_valid_reg <= s_valid;
    end
  end

  always @(posedge aclk) begin
    if (s_valid) begin
      delay_first_reg   <= s_first;
      delay_eol_reg     <= s_eol;
      delay_last_reg    <= s_last;
      delay_pad_reg     <= s_pad;
      delay_row_odd_reg <= s_row_odd;
      delay_data_reg    <= s_data;
    end
  end

  // Clamp to full scale and pick the black level per orientation
  reg     [LANES*PIX_W-1:0] clamp_value_next;
  reg     [LANES*PIX_W-1:0] clamp_black_next;
  reg     [      LANES-1:0] clamp_sat_next;

  integer                   lane;
  reg     [      RAW_W-1:0] raw;
  reg     [            1:0] orientation;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      raw = delay_data_reg[lane*RAW_W+:RAW_W];
      clamp_sat_next[lane] = (raw >= {4'd0, full_scale});
      clamp_value_next[lane*PIX_W+:PIX_W] = clamp_sat_next[lane] ? full_scale : raw[PIX_W-1:0];
      orientation = act_layout[2*{delay_row_odd_reg, lane[0]}+:2];
      case (orientation)
        `DPL_ORI_0:  clamp_black_next[lane*PIX_W+:PIX_W] = act_black[0*PIX_W+:PIX_W];
        `DPL_ORI_45: clamp_black_next[lane*PIX_W+:PIX_W] = act_black[1*PIX_W+:PIX_W];
        `DPL_ORI_90: clamp_black_next[lane*PIX_W+:PIX_W] = act_black[2*PIX_W+:PIX_W];
        default:     clamp_black_next[lane*PIX_W+:PIX_W] = act_black[3*PIX_W+:PIX_W];
      endcase
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      clamp_valid_reg <= 1'b0;
    end else begin
      clamp_valid_reg <= delay_valid_reg;
    end
  end

  always @(posedge aclk) begin
    if (delay_valid_reg) begin
      clamp_first_reg <= delay_first_reg;
      clamp_eol_reg   <= delay_eol_reg;
      clamp_last_reg  <= delay_last_reg;
      clamp_pad_reg   <= delay_pad_reg;
      clamp_value_reg <= clamp_value_next;
      clamp_black_reg <= clamp_black_next;
      clamp_sat_reg   <= clamp_sat_next;
    end
  end

  // Subtract the black level, clamp at zero and scale to 12 bits
  reg [LANES*PIX_W-1:0] level_next;
  reg [        PIX_W:0] difference;
  reg [      PIX_W-1:0] level;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      difference = {1'b0, clamp_value_reg[lane*PIX_W+:PIX_W]} -
          {1'b0, clamp_black_reg[lane*PIX_W+:PIX_W]};
      level = difference[PIX_W] ? {PIX_W{1'b0}} : difference[PIX_W-1:0];
      case (act_bits)
        `DPL_BITS_8:  level = {level[7:0], 4'd0};
        `DPL_BITS_10: level = {level[9:0], 2'd0};
        default:      level = level;
      endcase
      level_next[lane*PIX_W+:PIX_W] = clamp_pad_reg ? {PIX_W{1'b0}} : level;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= clamp_valid_reg;
    end
  end

  always @(posedge aclk) begin
    if (clamp_valid_reg) begin
      m_first <= clamp_first_reg;
      m_eol   <= clamp_eol_reg;
      m_last  <= clamp_last_reg;
      m_data  <= level_next;
      m_sat   <= clamp_pad_reg ? {LANES{1'b0}} : clamp_sat_reg;
      m_pad   <= {LANES{clamp_pad_reg}};
    end
  end

endmodule
