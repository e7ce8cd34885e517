// Color map and plane packing

`include "dpl_defs.vh"

module dpl_map (
    input wire aclk,
    input wire aresetn,

    // Active set
    input wire [`DPL_SLOTS*`DPL_FMT_W-1:0] act_plane_fmt,
    input wire [                      7:0] act_map_gain,
    input wire [                      3:0] act_map_shift,
    input wire                             act_map_tone_bank,

    // Tone table writes
    input wire       tone_wr_en,
    input wire       tone_wr_bank,
    input wire [7:0] tone_wr_addr,
    input wire [7:0] tone_wr_data,

    // Pixels from the polarization unit
    input wire                              s_valid,
    input wire                              s_sof,
    input wire                              s_eol,
    input wire                              s_eof,
    input wire [            `DPL_LANES-1:0] s_mask,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s0,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s1,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s2,
    input wire [`DPL_LANES*`DPL_DOLP_W-1:0] s_dolp,
    input wire [`DPL_LANES*`DPL_AOLP_W-1:0] s_aolp,
    input wire [            `DPL_LANES-1:0] s_sat,
    input wire [            `DPL_LANES-1:0] s_pad,
    input wire [            `DPL_LANES-1:0] s_clamp,
    input wire [            `DPL_LANES-1:0] s_floor,

    // Frame retired
    output reg        frame_end,
    output reg [31:0] sat_count,
    output reg [31:0] clamp_count,

    // Words to the DMA
    output wire [             `DPL_SLOTS-1:0] m_word_valid,
    output wire [  `DPL_SLOTS*`DPL_BUS_W-1:0] m_word_data,
    output wire [`DPL_SLOTS*`DPL_BYTES_W-1:0] m_word_bytes,
    output wire [             `DPL_SLOTS-1:0] m_word_eol,
    output wire [             `DPL_SLOTS-1:0] m_word_eof
);

  localparam LANES = `DPL_LANES;
  localparam SLOTS = `DPL_SLOTS;
  localparam STK_W = `DPL_STK_W;
  localparam DOLP_W = `DPL_DOLP_W;
  localparam AOLP_W = `DPL_AOLP_W;

  // The color map takes three cycles more than the other encodings
  localparam ALIGN = 3;
  localparam CODES_W = LANES * (5 * 16 + 2 * 8);
  localparam CTRL_W = 3 + 3 * 3;

  // Encoded beat
  reg                    beat_valid_reg;
  reg                    beat_sof_reg;
  reg                    beat_eol_reg;
  reg                    beat_eof_reg;
  reg     [         2:0] beat_pixels_reg;
  reg     [         2:0] beat_sat_reg;
  reg     [         2:0] beat_clamp_reg;
  wire    [16*LANES-1:0] s0_codes;
  wire    [16*LANES-1:0] s1_codes;
  wire    [16*LANES-1:0] s2_codes;
  wire    [ 8*LANES-1:0] dolp8_codes;
  wire    [16*LANES-1:0] dolp16_codes;
  wire    [ 8*LANES-1:0] aolp8_codes;
  wire    [16*LANES-1:0] aolp16_codes;
  wire    [ 8*LANES-1:0] tone_index;
  wire    [ 8*LANES-1:0] tone_value;

  // Beat aligned with its colors
  reg     [   ALIGN-1:0] align_valid_reg;
  reg     [  CTRL_W-1:0] align_ctrl_reg       [0:ALIGN-1];
  reg     [ CODES_W-1:0] align_codes_reg      [0:ALIGN-1];
  wire                   aligned_valid;
  wire                   aligned_sof;
  wire                   aligned_eol;
  wire                   aligned_eof;
  wire    [         2:0] aligned_pixels;
  wire    [         2:0] aligned_sat;
  wire    [         2:0] aligned_clamp;
  wire    [16*LANES-1:0] aligned_s0_codes;
  wire    [16*LANES-1:0] aligned_s1_codes;
  wire    [16*LANES-1:0] aligned_s2_codes;
  wire    [ 8*LANES-1:0] aligned_dolp8_codes;
  wire    [16*LANES-1:0] aligned_dolp16_codes;
  wire    [ 8*LANES-1:0] aligned_aolp8_codes;
  wire    [16*LANES-1:0] aligned_aolp16_codes;
  wire    [32*LANES-1:0] rgb_codes;

  // Selected beat and its counts
  reg                    chunk_valid_reg;
  reg                    chunk_eof_reg;
  reg     [        31:0] sat_total_reg;
  reg     [        31:0] clamp_total_reg;

  // Color settings
  reg     [         7:0] gain_reg;
  reg     [         3:0] shift_reg;
  reg                    tone_bank_reg;

  integer                stage;

  // Count the pixels of a beat
  function [2:0] ones;
    input [LANES-1:0] bits;
    integer index;
    begin
      ones = 3'd0;
      for (index = 0; index < LANES; index = index + 1) begin
        ones = ones + {2'b00, bits[index]};
      end
    end
  endfunction

  wire [LANES-1:0] real_lanes = s_mask & ~s_pad;

  // Copy the color settings next to the lanes. They hold for the whole
  // frame, and the flop ends the wire from the register block before the
  // tone index and gain logic.
  always @(posedge aclk) begin
    if (!aresetn) begin
      gain_reg      <= 8'd0;
      shift_reg     <= 4'd0;
      tone_bank_reg <= 1'b0;
    end else begin
      gain_reg      <= act_map_gain;
      shift_reg     <= act_map_shift;
      tone_bank_reg <= act_map_tone_bank;
    end
  end

  // Encode the lanes and map their colors
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      dpl_map_lane u_lane (
          .aclk       (aclk),
          .lane_on    (s_mask[lane]),
          .pad        (s_pad[lane]),
          .s0         (s_s0[STK_W*lane+:STK_W]),
          .s1         (s_s1[STK_W*lane+:STK_W]),
          .s2         (s_s2[STK_W*lane+:STK_W]),
          .dolp       (s_dolp[DOLP_W*lane+:DOLP_W]),
          .aolp       (s_aolp[AOLP_W*lane+:AOLP_W]),
          .tone_shift (shift_reg),
          .s0_code    (s0_codes[16*lane+:16]),
          .s1_code    (s1_codes[16*lane+:16]),
          .s2_code    (s2_codes[16*lane+:16]),
          .dolp8_code (dolp8_codes[8*lane+:8]),
          .dolp16_code(dolp16_codes[16*lane+:16]),
          .aolp8_code (aolp8_codes[8*lane+:8]),
          .aolp16_code(aolp16_codes[16*lane+:16]),
          .tone_index (tone_index[8*lane+:8])
      );

      dpl_map_color u_color (
          .aclk    (aclk),
          .lane_on (s_mask[lane]),
          .pad     (s_pad[lane]),
          .sat     (s_sat[lane]),
          .clamp   (s_clamp[lane]),
          .floor   (s_floor[lane]),
          .dolp    (s_dolp[DOLP_W*lane+:DOLP_W]),
          .aolp    (s_aolp[AOLP_W*lane+:AOLP_W]),
          .gain    (gain_reg),
          .tone    (tone_value[8*lane+:8]),
          .rgb_code(rgb_codes[32*lane+:32])
      );
    end
  endgenerate

  dpl_map_tone u_tone (
      .aclk    (aclk),
      .wr_en   (tone_wr_en),
      .wr_bank (tone_wr_bank),
      .wr_addr (tone_wr_addr),
      .wr_data (tone_wr_data),
      .rd_bank (tone_bank_reg),
      .rd_index(tone_index),
      .rd_value(tone_value)
  );

  always @(posedge aclk) begin
    if (!aresetn) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= s_valid;
    end
  end

  always @(posedge aclk) begin
    beat_sof_reg    <= s_sof;
    beat_eol_reg    <= s_eol;
    beat_eof_reg    <= s_eof;
    beat_pixels_reg <= ones(s_mask);
    beat_sat_reg    <= ones(real_lanes & s_sat);
    beat_clamp_reg  <= ones(real_lanes & s_clamp);
  end

  // Hold the encoded beat until its colors are ready
  always @(posedge aclk) begin
    if (!aresetn) begin
      align_valid_reg <= {ALIGN{1'b0}};
    end else begin
      align_valid_reg <= {align_valid_reg[ALIGN-2:0], beat_valid_reg};
    end
  end

  always @(posedge aclk) begin
    align_ctrl_reg[0] <= {
      beat_sof_reg, beat_eol_reg, beat_eof_reg, beat_pixels_reg, beat_sat_reg, beat_clamp_reg
    };
    align_codes_reg[0] <= {
      s0_codes, s1_codes, s2_codes, dolp8_codes, dolp16_codes, aolp8_codes, aolp16_codes
    };
    for (stage = 1; stage < ALIGN; stage = stage + 1) begin
      align_ctrl_reg[stage]  <= align_ctrl_reg[stage-1];
      align_codes_reg[stage] <= align_codes_reg[stage-1];
    end
  end

  assign aligned_valid = align_valid_reg[ALIGN-1];
  assign {aligned_sof, aligned_eol, aligned_eof, aligned_pixels, aligned_sat, aligned_clamp} =
      align_ctrl_reg[ALIGN-1];
  assign {aligned_s0_codes, aligned_s1_codes, aligned_s2_codes, aligned_dolp8_codes,
          aligned_dolp16_codes, aligned_aolp8_codes, aligned_aolp16_codes} = align_codes_reg[ALIGN-1];

  // Pack every slot
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      dpl_map_pack u_pack (
          .aclk        (aclk),
          .aresetn     (aresetn),
          .fmt         (act_plane_fmt[`DPL_FMT_W*slot+:`DPL_FMT_W]),
          .beat_valid  (aligned_valid),
          .beat_eol    (aligned_eol),
          .beat_eof    (aligned_eof),
          .beat_pixels (aligned_pixels),
          .s0_codes    (aligned_s0_codes),
          .s1_codes    (aligned_s1_codes),
          .s2_codes    (aligned_s2_codes),
          .dolp8_codes (aligned_dolp8_codes),
          .dolp16_codes(aligned_dolp16_codes),
          .aolp8_codes (aligned_aolp8_codes),
          .aolp16_codes(aligned_aolp16_codes),
          .rgb_codes   (rgb_codes),
          .word_valid  (m_word_valid[slot]),
          .word_data   (m_word_data[`DPL_BUS_W*slot+:`DPL_BUS_W]),
          .word_bytes  (m_word_bytes[`DPL_BYTES_W*slot+:`DPL_BYTES_W]),
          .word_eol    (m_word_eol[slot]),
          .word_eof    (m_word_eof[slot])
      );
    end
  endgenerate

  // Count flagged pixels over the frame, alongside the slot select stage
  always @(posedge aclk) begin
    if (!aresetn) begin
      chunk_valid_reg <= 1'b0;
      chunk_eof_reg   <= 1'b0;
      sat_total_reg   <= 32'd0;
      clamp_total_reg <= 32'd0;
    end else begin
      chunk_valid_reg <= aligned_valid;
      chunk_eof_reg   <= aligned_eof;
      if (aligned_valid) begin
        sat_total_reg   <= (aligned_sof ? 32'd0 : sat_total_reg) + {29'd0, aligned_sat};
        clamp_total_reg <= (aligned_sof ? 32'd0 : clamp_total_reg) + {29'd0, aligned_clamp};
      end
    end
  end

  // Retire the frame with its last words
  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_end   <= 1'b0;
      sat_count   <= 32'd0;
      clamp_count <= 32'd0;
    end else begin
      frame_end <= chunk_valid_reg && chunk_eof_reg;
      if (chunk_valid_reg && chunk_eof_reg) begin
        sat_count   <= sat_total_reg;
        clamp_count <= clamp_total_reg;
      end
    end
  end

endmodule
