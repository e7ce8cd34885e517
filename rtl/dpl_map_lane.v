// Plane encodings of one lane

`include "dpl_defs.vh"

module dpl_map_lane (
    input wire aclk,

    // Pixel from the polarization unit
    input wire                   lane_on,
    input wire                   pad,
    input wire [ `DPL_STK_W-1:0] s0,
    input wire [ `DPL_STK_W-1:0] s1,
    input wire [ `DPL_STK_W-1:0] s2,
    input wire [`DPL_DOLP_W-1:0] dolp,
    input wire [`DPL_AOLP_W-1:0] aolp,
    input wire [            3:0] tone_shift,

    // Encoded pixel, one cycle later
    output reg [15:0] s0_code,
    output reg [15:0] s1_code,
    output reg [15:0] s2_code,
    output reg [ 7:0] dolp8_code,
    output reg [15:0] dolp16_code,
    output reg [ 7:0] aolp8_code,
    output reg [15:0] aolp16_code,

    // Tone table index, same cycle
    output reg [7:0] tone_index
);

  localparam STK_W = `DPL_STK_W;

  wire real_pixel = lane_on && !pad;
  wire s0_negative = s0[STK_W-1];
  wire s0_over = !s0_negative && (|s0[STK_W-2:16]);
  wire s1_over = (s1[STK_W-1:15] != {(STK_W - 15) {s1[STK_W-1]}});
  wire s2_over = (s2[STK_W-1:15] != {(STK_W - 15) {s2[STK_W-1]}});
  wire [8:0] dolp_rounded = {1'b0, dolp[15:8]} + {8'd0, dolp[7]};
  wire [7:0] aolp_rounded = aolp[15:8] + {7'd0, aolp[7]};
  wire aolp_invalid = (aolp == `DPL_AOLP16_INVALID);
  wire [STK_W-2:0] s0_shifted = s0[STK_W-2:0] >> tone_shift;

  // Clamp and round to every format
  always @(posedge aclk) begin
    if (!real_pixel || s0_negative) begin
      s0_code <= 16'd0;
    end else if (s0_over) begin
      s0_code <= 16'hFFFF;
    end else begin
      s0_code <= s0[15:0];
    end

    if (!real_pixel) begin
      s1_code <= 16'd0;
    end else if (s1_over) begin
      s1_code <= {s1[STK_W-1], {15{!s1[STK_W-1]}}};
    end else begin
      s1_code <= s1[15:0];
    end

    if (!real_pixel) begin
      s2_code <= 16'd0;
    end else if (s2_over) begin
      s2_code <= {s2[STK_W-1], {15{!s2[STK_W-1]}}};
    end else begin
      s2_code <= s2[15:0];
    end

    if (!real_pixel) begin
      dolp8_code  <= 8'd0;
      dolp16_code <= 16'd0;
    end else begin
      dolp8_code  <= dolp_rounded[8] ? 8'hFF : dolp_rounded[7:0];
      dolp16_code <= dolp;
    end

    // Angles round to the nearest 8-bit code modulo 180 degrees, and the code
    // that rounds to 0xFF moves down to 0xFE to keep 0xFF invalid
    if (!real_pixel || aolp_invalid) begin
      aolp8_code  <= `DPL_AOLP8_INVALID;
      aolp16_code <= `DPL_AOLP16_INVALID;
    end else begin
      aolp8_code <= (aolp_rounded == `DPL_AOLP8_INVALID) ? `DPL_AOLP8_INVALID - 8'd1 : aolp_rounded;
      aolp16_code <= aolp;
    end
  end

  // Index the tone table from the shifted s0
  always @(*) begin
    if (!real_pixel || s0_negative) begin
      tone_index = 8'd0;
    end else if (|s0_shifted[STK_W-2:8]) begin
      tone_index = 8'hFF;
    end else begin
      tone_index = s0_shifted[7:0];
    end
  end

endmodule
