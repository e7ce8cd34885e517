// Plane slot packer

`include "dpl_defs.vh"

module dpl_map_pack (
    input wire aclk,
    input wire aresetn,

    // Slot format from the active set
    input wire [`DPL_FMT_W-1:0] fmt,

    // Encoded beat
    input wire         beat_valid,
    input wire         beat_eol,
    input wire         beat_eof,
    input wire [  2:0] beat_pixels,
    input wire [ 63:0] s0_codes,
    input wire [ 63:0] s1_codes,
    input wire [ 63:0] s2_codes,
    input wire [ 31:0] dolp8_codes,
    input wire [ 63:0] dolp16_codes,
    input wire [ 31:0] aolp8_codes,
    input wire [ 63:0] aolp16_codes,
    input wire [127:0] rgb_codes,

    // Packed words
    output reg                    word_valid,
    output reg [  `DPL_BUS_W-1:0] word_data,
    output reg [`DPL_BYTES_W-1:0] word_bytes,
    output reg                    word_eol,
    output reg                    word_eof
);

  localparam BUS_BYTES = `DPL_BUS_BYTES;
  localparam BYTES_W = `DPL_BYTES_W;
  localparam CHUNK_W = 128;

  // Pixel sizes as log2 of the bytes a pixel
  localparam [1:0] SIZE_1 = 2'd0;
  localparam [1:0] SIZE_2 = 2'd1;
  localparam [1:0] SIZE_4 = 2'd2;

  reg                      enable_reg;
  reg     [           1:0] size_reg;
  reg     [`DPL_FMT_W-1:0] fmt_reg;

  reg                      chunk_valid_reg;
  reg                      chunk_eol_reg;
  reg                      chunk_eof_reg;
  reg     [   CHUNK_W-1:0] chunk_reg;
  reg     [           4:0] chunk_bytes_reg;
  reg     [   BYTES_W-1:0] fill_reg;

  reg                      enable_next;
  reg     [           1:0] size_next;
  reg     [   CHUNK_W-1:0] chunk_next;
  reg     [`DPL_BUS_W-1:0] spread;
  reg     [ BUS_BYTES-1:0] byte_write;

  integer                  byte_index;

  // Decode the format
  always @(*) begin
    enable_next = 1'b1;
    size_next   = SIZE_2;
    case (fmt)
      `DPL_FMT_S0, `DPL_FMT_S1, `DPL_FMT_S2, `DPL_FMT_DOLP16, `DPL_FMT_AOLP16: begin
        size_next = SIZE_2;
      end
      `DPL_FMT_DOLP8, `DPL_FMT_AOLP8: begin
        size_next = SIZE_1;
      end
      `DPL_FMT_RGB: begin
        size_next = SIZE_4;
      end
      default: begin
        enable_next = 1'b0;
      end
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      enable_reg <= 1'b0;
      size_reg   <= SIZE_2;
      fmt_reg    <= `DPL_FMT_OFF;
    end else begin
      enable_reg <= enable_next;
      size_reg   <= size_next;
      fmt_reg    <= fmt;
    end
  end

  // Select the slot's pixels of the beat
  always @(*) begin
    chunk_next = {CHUNK_W{1'b0}};
    case (fmt_reg)
      `DPL_FMT_S0: chunk_next[63:0] = s0_codes;
      `DPL_FMT_S1: chunk_next[63:0] = s1_codes;
      `DPL_FMT_S2: chunk_next[63:0] = s2_codes;
      `DPL_FMT_DOLP8: chunk_next[31:0] = dolp8_codes;
      `DPL_FMT_DOLP16: chunk_next[63:0] = dolp16_codes;
      `DPL_FMT_AOLP8: chunk_next[31:0] = aolp8_codes;
      `DPL_FMT_AOLP16: chunk_next[63:0] = aolp16_codes;
      `DPL_FMT_RGB: chunk_next = rgb_codes;
      default: chunk_next = {CHUNK_W{1'b0}};
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      chunk_valid_reg <= 1'b0;
    end else begin
      chunk_valid_reg <= beat_valid && enable_reg;
    end
  end

  always @(posedge aclk) begin
    chunk_reg       <= chunk_next;
    chunk_bytes_reg <= {2'b00, beat_pixels} << size_reg;
    chunk_eol_reg   <= beat_eol;
    chunk_eof_reg   <= beat_eof;
  end

  // Place the chunk at the fill point. Only a line's last beat can be partial,
  // so a chunk never straddles two words and the fill point is always a
  // multiple of the chunk size.
  wire [BYTES_W-1:0] total = fill_reg + {1'b0, chunk_bytes_reg};
  wire word_done = total[BYTES_W-1] || chunk_eol_reg;

  always @(*) begin
    case (size_reg)
      SIZE_1:  spread = {(`DPL_BUS_W / 32) {chunk_reg[31:0]}};
      SIZE_4:  spread = {(`DPL_BUS_W / CHUNK_W) {chunk_reg}};
      default: spread = {(`DPL_BUS_W / 64) {chunk_reg[63:0]}};
    endcase
    for (byte_index = 0; byte_index < BUS_BYTES; byte_index = byte_index + 1) begin
      case (size_reg)
        SIZE_1:  byte_write[byte_index] = (byte_index[4:2] == fill_reg[4:2]);
        SIZE_4:  byte_write[byte_index] = (byte_index[4] == fill_reg[4]);
        default: byte_write[byte_index] = (byte_index[4:3] == fill_reg[4:3]);
      endcase
    end
  end

  always @(posedge aclk) begin
    if (chunk_valid_reg) begin
      for (byte_index = 0; byte_index < BUS_BYTES; byte_index = byte_index + 1) begin
        if (byte_write[byte_index]) begin
          word_data[8*byte_index+:8] <= spread[8*byte_index+:8];
        end
      end
      word_bytes <= total;
      word_eol   <= chunk_eol_reg;
      word_eof   <= chunk_eof_reg;
    end
  end

  // Emit a word when it is full or the line ends
  always @(posedge aclk) begin
    if (!aresetn) begin
      fill_reg   <= {BYTES_W{1'b0}};
      word_valid <= 1'b0;
    end else begin
      word_valid <= chunk_valid_reg && word_done;
      if (chunk_valid_reg) begin
        fill_reg <= word_done ? {BYTES_W{1'b0}} : total;
      end
    end
  end

endmodule
