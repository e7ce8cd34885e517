// Color map of one lane

`include "dpl_defs.vh"

module dpl_map_color (
    input wire aclk,

    // Pixel from the polarization unit
    input wire                   lane_on,
    input wire                   pad,
    input wire                   sat,
    input wire                   clamp,
    input wire                   floor,
    input wire [`DPL_DOLP_W-1:0] dolp,
    input wire [`DPL_AOLP_W-1:0] aolp,
    input wire [            7:0] gain,

    // Tone value of the pixel, one cycle later
    input wire [7:0] tone,

    // RGB pixel with its flag byte, four cycles after the pixel
    output reg [31:0] rgb_code
);

  localparam DOLP_W = `DPL_DOLP_W;
  localparam AOLP_W = `DPL_AOLP_W;
  localparam GAIN_W = 8;
  localparam VALUE_W = 8;
  localparam FLAGS_W = 4;

  // DoLP16 times the 4.4 gain has 20 fraction bits, so 2^20 is a saturation of 1
  localparam PRODUCT_W = DOLP_W + GAIN_W;
  localparam SAT_FRAC = 20;

  // Six hue sectors with a 16-bit fraction each
  localparam HUE_W = AOLP_W + 3;
  localparam FRAC_W = 16;
  localparam SECTOR_W = 3;

  // Chroma in value codes with 20 fraction bits, and its top 16 bits for the ramp
  localparam CHROMA_W = VALUE_W + SAT_FRAC;
  localparam RAMP_IN_W = 16;
  localparam RAMP_PRODUCT_W = RAMP_IN_W + FRAC_W;
  localparam RAMP_DROP = RAMP_PRODUCT_W - CHROMA_W;
  localparam [SAT_FRAC-1:0] HALF = {1'b1, {(SAT_FRAC - 1) {1'b0}}};

  localparam [SECTOR_W-1:0] SECTOR_RED_GREEN = 3'd0;
  localparam [SECTOR_W-1:0] SECTOR_GREEN_RED = 3'd1;
  localparam [SECTOR_W-1:0] SECTOR_GREEN_BLUE = 3'd2;
  localparam [SECTOR_W-1:0] SECTOR_BLUE_GREEN = 3'd3;
  localparam [SECTOR_W-1:0] SECTOR_BLUE_RED = 3'd4;

  // Saturation product and hue sector
  reg [PRODUCT_W-1:0] product1_reg;
  reg [SECTOR_W-1:0] sector1_reg;
  reg [FRAC_W-1:0] frac1_reg;
  reg [FLAGS_W-1:0] flags1_reg;
  reg blank1_reg;

  // Chroma
  reg [CHROMA_W-1:0] chroma2_reg;
  reg [VALUE_W-1:0] value2_reg;
  reg [SECTOR_W-1:0] sector2_reg;
  reg [FRAC_W-1:0] frac2_reg;
  reg [FLAGS_W-1:0] flags2_reg;
  reg blank2_reg;

  // Lowest channel and the ramp across the sector
  reg [CHROMA_W-1:0] low3_reg;
  reg [CHROMA_W-1:0] ramp3_reg;
  reg [VALUE_W-1:0] value3_reg;
  reg [SECTOR_W-1:0] sector3_reg;
  reg [FLAGS_W-1:0] flags3_reg;
  reg blank3_reg;

  wire [DOLP_W-1:0] dolp_shown = floor ? {DOLP_W{1'b0}} : dolp;
  // Six times the code never reaches sector 6, even for the invalid code
  wire [HUE_W-1:0] hue = {1'b0, aolp, 2'b00} + {2'b00, aolp, 1'b0};
  reg [FLAGS_W-1:0] flags;

  wire saturated = |product1_reg[PRODUCT_W-1:SAT_FRAC];
  wire [CHROMA_W-1:0] chroma_part = {{SAT_FRAC{1'b0}}, tone} *
      {{VALUE_W{1'b0}}, product1_reg[SAT_FRAC-1:0]};
  // Only the ramp bits at and above the chroma's fraction point are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAMP_PRODUCT_W-1:0] ramp_product = chroma2_reg[CHROMA_W-1-:RAMP_IN_W] * frac2_reg;
  wire [CHROMA_W-1:0] rise = low3_reg + ramp3_reg;
  wire [CHROMA_W-1:0] fall = {value3_reg, HALF} - ramp3_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VALUE_W-1:0] low_code = low3_reg[CHROMA_W-1-:VALUE_W];
  wire [VALUE_W-1:0] rise_code = rise[CHROMA_W-1-:VALUE_W];
  wire [VALUE_W-1:0] fall_code = fall[CHROMA_W-1-:VALUE_W];
  wire [VALUE_W-1:0] mid_code = sector3_reg[0] ? fall_code : rise_code;
  reg [3*VALUE_W-1:0] color;

  // Gather the flag byte
  always @(*) begin
    flags                      = {FLAGS_W{1'b0}};
    flags[`DPL_RGB_FLAG_SAT]   = sat;
    flags[`DPL_RGB_FLAG_CLAMP] = clamp;
    flags[`DPL_RGB_FLAG_FLOOR] = floor;
    flags[`DPL_RGB_FLAG_PAD]   = pad;
  end

  // Scale the saturation and split the hue
  always @(posedge aclk) begin
    product1_reg <= {{GAIN_W{1'b0}}, dolp_shown} * {{DOLP_W{1'b0}}, gain};
    sector1_reg  <= hue[HUE_W-1-:SECTOR_W];
    frac1_reg    <= hue[FRAC_W-1:0];
    flags1_reg   <= lane_on ? flags : {FLAGS_W{1'b0}};
    blank1_reg   <= !lane_on || pad;
  end

  // Form the chroma, with the saturation clamped to 1
  always @(posedge aclk) begin
    chroma2_reg <= saturated ? {tone, {SAT_FRAC{1'b0}}} : chroma_part;
    value2_reg  <= tone;
    sector2_reg <= sector1_reg;
    frac2_reg   <= frac1_reg;
    flags2_reg  <= flags1_reg;
    blank2_reg  <= blank1_reg;
  end

  // Subtract the chroma from the value and scale it by the hue fraction.
  // The ramp keeps 16 bits of chroma, which is within 2^-8 of a code.
  always @(posedge aclk) begin
    low3_reg    <= {value2_reg, HALF} - chroma2_reg;
    ramp3_reg   <= ramp_product[RAMP_PRODUCT_W-1:RAMP_DROP];
    value3_reg  <= value2_reg;
    sector3_reg <= sector2_reg;
    flags3_reg  <= flags2_reg;
    blank3_reg  <= blank2_reg;
  end

  // Place the three levels by sector. The middle level rises in even sectors
  // and falls in odd ones.
  always @(*) begin
    case (sector3_reg)
      SECTOR_RED_GREEN: color = {value3_reg, mid_code, low_code};
      SECTOR_GREEN_RED: color = {mid_code, value3_reg, low_code};
      SECTOR_GREEN_BLUE: color = {low_code, value3_reg, mid_code};
      SECTOR_BLUE_GREEN: color = {low_code, mid_code, value3_reg};
      SECTOR_BLUE_RED: color = {mid_code, low_code, value3_reg};
      default: color = {value3_reg, low_code, mid_code};
    endcase
  end

  always @(posedge aclk) begin
    rgb_code <= {
      {(32 - FLAGS_W - 3 * VALUE_W) {1'b0}}, flags3_reg, blank3_reg ? {(3 * VALUE_W) {1'b0}} : color
    };
  end

endmodule
