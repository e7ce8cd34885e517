// HDR shadow and active sets

`include "dpl_hdr_defs.vh"
`include "dpl_hdr_regs.vh"

module dpl_hdr_reg_set (
    input wire aclk,
    input wire aresetn,

    // Register access
    input  wire                            wr_en,
    input  wire [`DPL_HDR_AXIL_ADDR_W-1:0] wr_addr,
    input  wire [                    31:0] wr_data,
    input  wire [                     3:0] wr_strb,
    input  wire [`DPL_HDR_AXIL_ADDR_W-1:0] rd_addr,
    output reg  [                    31:0] rd_data,

    // Commit
    input  wire fe_sof_take,
    input  wire ctrl_out_enable,
    output reg  pending,
    output wire commit_taken,

    // Settings of the next frame
    output wire [`DPL_HDR_X_W-1:0] nxt_width,
    output wire [`DPL_HDR_Y_W-1:0] nxt_height,
    output wire [             2:0] nxt_expo_count,
    output wire                    nxt_expo_counted,
    output wire [             1:0] nxt_expo_first,
    output wire                    nxt_sync,
    output wire                    nxt_restart,
    output wire [             1:0] nxt_ring,

    // Active set
    output reg [      `DPL_HDR_X_W-1:0] act_width,
    output reg [      `DPL_HDR_Y_W-1:0] act_height,
    output reg [                   1:0] act_bits,
    output reg                          act_phase_x,
    output reg                          act_phase_y,
    output reg [    `DPL_HDR_PIX_W-1:0] act_clip,
    output reg [ `DPL_HDR_BLACKS_W-1:0] act_black,
    output reg [   `DPL_HDR_CONF_W-1:0] act_cmax,
    output reg [  `DPL_HDR_GAINS_W-1:0] act_gain,
    output reg [`DPL_HDR_WEIGHTS_W-1:0] act_weight,
    output reg [ `DPL_HDR_NOISES_W-1:0] act_noise,
    output reg [   `DPL_HDR_ADDR_W-1:0] act_base,
    output reg [  `DPL_HDR_PITCH_W-1:0] act_pitch,
    output reg [ `DPL_HDR_STRIDE_W-1:0] act_stride,
    output reg [  `DPL_HDR_SHIFT_W-1:0] act_out_shift,
    output reg                          act_out_wide,
    output reg                          act_out_enable
);

  localparam AW = `DPL_HDR_AXIL_ADDR_W;
  localparam X_W = `DPL_HDR_X_W;
  localparam Y_W = `DPL_HDR_Y_W;
  localparam PIX_W = `DPL_HDR_PIX_W;
  localparam BLACK_W = `DPL_HDR_BLACK_W;
  localparam CONF_W = `DPL_HDR_CONF_W;
  localparam GAIN_W = `DPL_HDR_GAIN_W;
  localparam NOISE_W = `DPL_HDR_NOISE_W;
  localparam SHIFT_W = `DPL_HDR_SHIFT_W;
  localparam EXPOS = `DPL_HDR_EXPOS;
  localparam ADDR_W = `DPL_HDR_ADDR_W;
  localparam PITCH_W = `DPL_HDR_PITCH_W;
  localparam STRIDE_W = `DPL_HDR_STRIDE_W;

  // The shadow registers fill 32 consecutive words from GEOM to OUT
  localparam SHADOW_REGS = 32;
  localparam INDEX_W = 5;
  localparam integer SHADOW_FIRST = `DPL_HDR_REG_GEOM;
  localparam [AW-1:0] SHADOW_BASE = `DPL_HDR_REG_GEOM;

  // Word index of each shadow register
  localparam integer GEOM_AT = (`DPL_HDR_REG_GEOM - SHADOW_FIRST) / 4;
  localparam integer FORMAT_AT = (`DPL_HDR_REG_FORMAT - SHADOW_FIRST) / 4;
  localparam integer CLIP_AT = (`DPL_HDR_REG_CLIP_LEVEL - SHADOW_FIRST) / 4;
  localparam integer BLACK0_AT = (`DPL_HDR_REG_BLACK0 - SHADOW_FIRST) / 4;
  localparam integer BLACK1_AT = (`DPL_HDR_REG_BLACK1 - SHADOW_FIRST) / 4;
  localparam integer EXPO_AT = (`DPL_HDR_REG_EXPO - SHADOW_FIRST) / 4;
  localparam integer GAIN0_AT = (`DPL_HDR_REG_GAIN0 - SHADOW_FIRST) / 4;
  localparam integer WEIGHT0_AT = (`DPL_HDR_REG_WEIGHT0 - SHADOW_FIRST) / 4;
  localparam integer NOISE0_AT = (`DPL_HDR_REG_NOISE0 - SHADOW_FIRST) / 4;
  localparam integer BASE_LO_AT = (`DPL_HDR_REG_STATE_BASE_LO - SHADOW_FIRST) / 4;
  localparam integer BASE_HI_AT = (`DPL_HDR_REG_STATE_BASE_HI - SHADOW_FIRST) / 4;
  localparam integer PITCH_AT = (`DPL_HDR_REG_STATE_PITCH - SHADOW_FIRST) / 4;
  localparam integer STRIDE_AT = (`DPL_HDR_REG_STATE_STRIDE - SHADOW_FIRST) / 4;
  localparam integer RING_AT = (`DPL_HDR_REG_STATE_RING - SHADOW_FIRST) / 4;
  localparam integer OUT_AT = (`DPL_HDR_REG_OUT - SHADOW_FIRST) / 4;
  localparam integer WEIGHT_REGS = 2 * EXPOS;
  localparam integer NOISE_REGS = `DPL_HDR_LEVELS / 2;

  // Writable bits of each shadow register
  localparam [31:0] GEOM_MASK = `DPL_HDR_REG_GEOM_WIDTH_MASK | `DPL_HDR_REG_GEOM_HEIGHT_MASK;
  localparam [31:0] FORMAT_MASK =
      `DPL_HDR_REG_FORMAT_BITS_MASK | `DPL_HDR_REG_FORMAT_PHASE_X | `DPL_HDR_REG_FORMAT_PHASE_Y;
  localparam [31:0] BLACK_WORD_MASK =
      (`DPL_HDR_REG_BLACK_MASK << `DPL_HDR_REG_BLACK_LO_SHIFT) |
      (`DPL_HDR_REG_BLACK_MASK << `DPL_HDR_REG_BLACK_HI_SHIFT);
  localparam NOISE_LO_SHIFT = `DPL_HDR_REG_NOISE_SHIFT(0);
  localparam NOISE_HI_SHIFT = `DPL_HDR_REG_NOISE_SHIFT(1);
  localparam [31:0] NOISE_MASK =
      (`DPL_HDR_REG_NOISE_ENTRY_MASK << NOISE_LO_SHIFT) |
      (`DPL_HDR_REG_NOISE_ENTRY_MASK << NOISE_HI_SHIFT);
  localparam [31:0] EXPO_MASK =
      `DPL_HDR_REG_EXPO_COUNT_MASK | `DPL_HDR_REG_EXPO_SOURCE_COUNT |
      `DPL_HDR_REG_EXPO_FIRST_MASK | `DPL_HDR_REG_EXPO_SYNC | `DPL_HDR_REG_EXPO_RESTART |
      `DPL_HDR_REG_EXPO_C_MAX_MASK;
  localparam [31:0] OUT_MASK = `DPL_HDR_REG_OUT_SHIFT_MASK | `DPL_HDR_REG_OUT_WIDE;

  function [31:0] write_mask;
    input integer index;
    begin
      write_mask = 32'd0;
      if (index == GEOM_AT) write_mask = GEOM_MASK;
      if (index == FORMAT_AT) write_mask = FORMAT_MASK;
      if (index == CLIP_AT) write_mask = `DPL_HDR_REG_CLIP_LEVEL_MASK;
      if (index == BLACK0_AT || index == BLACK1_AT) write_mask = BLACK_WORD_MASK;
      if (index == EXPO_AT) write_mask = EXPO_MASK;
      if (index >= GAIN0_AT && index < GAIN0_AT + EXPOS) write_mask = `DPL_HDR_REG_GAIN_MASK;
      if (index >= WEIGHT0_AT && index < WEIGHT0_AT + WEIGHT_REGS) write_mask = 32'hFFFFFFFF;
      if (index >= NOISE0_AT && index < NOISE0_AT + NOISE_REGS) write_mask = NOISE_MASK;
      if (index == BASE_LO_AT) write_mask = `DPL_HDR_REG_STATE_BASE_LO_MASK;
      if (index == BASE_HI_AT) write_mask = `DPL_HDR_REG_STATE_BASE_HI_MASK;
      if (index == PITCH_AT) write_mask = `DPL_HDR_REG_STATE_PITCH_MASK;
      if (index == STRIDE_AT) write_mask = `DPL_HDR_REG_STATE_STRIDE_MASK;
      if (index == RING_AT) write_mask = `DPL_HDR_REG_STATE_RING_MASK;
      if (index == OUT_AT) write_mask = OUT_MASK;
    end
  endfunction

  function [31:0] reset_image;
    input integer index;
    begin
      reset_image = 32'd0;
      if (index == GEOM_AT) reset_image = `DPL_HDR_REG_GEOM_RESET;
      if (index == FORMAT_AT) reset_image = `DPL_HDR_REG_FORMAT_RESET;
      if (index == CLIP_AT) reset_image = `DPL_HDR_REG_CLIP_LEVEL_RESET;
      if (index == EXPO_AT) reset_image = `DPL_HDR_REG_EXPO_RESET;
      if (index >= GAIN0_AT && index < GAIN0_AT + EXPOS) reset_image = `DPL_HDR_REG_GAIN_RESET;
      if (index >= WEIGHT0_AT && index < WEIGHT0_AT + WEIGHT_REGS) begin
        reset_image = `DPL_HDR_REG_WEIGHT_RESET;
      end
      if (index == RING_AT) reset_image = `DPL_HDR_REG_STATE_RING_RESET;
      if (index == OUT_AT) reset_image = `DPL_HDR_REG_OUT_RESET;
    end
  endfunction

  // Frame size limits
  localparam [X_W-1:0] WIDTH_MIN = 13'd64;
  localparam [X_W-1:0] WIDTH_MAX = 13'd5376;
  localparam [Y_W-1:0] HEIGHT_MIN = 14'd8;
  localparam [Y_W-1:0] HEIGHT_MAX = 14'd8192;
  localparam [SHIFT_W-1:0] SHIFT_MAX = 4'd12;

  // Shadow words, reserved bits held at zero
  reg [32*SHADOW_REGS-1:0] shadow_reg;

  // Decode the register access
  wire [AW-1:0] rd_offset = rd_addr - SHADOW_BASE;
  wire [AW-1:0] wr_offset = wr_addr - SHADOW_BASE;
  wire rd_hit = !rd_offset[AW-1] && (rd_offset[1:0] == 2'b00);
  wire wr_hit = !wr_offset[AW-1] && (wr_offset[1:0] == 2'b00);
  wire [INDEX_W-1:0] rd_index = rd_offset[2+:INDEX_W];
  wire [INDEX_W-1:0] wr_index = wr_offset[2+:INDEX_W];
  wire [SHADOW_REGS-1:0] write_hit = {{(SHADOW_REGS - 1) {1'b0}}, wr_en && wr_hit} << wr_index;
  wire [31:0] byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  always @(*) begin
    rd_data = rd_hit ? shadow_reg[{rd_index, 5'd0}+:32] : 32'd0;
  end

  // Write the shadow words under their byte strobes
  genvar word;
  generate
    for (word = 0; word < SHADOW_REGS; word = word + 1) begin : g_word
      localparam [31:0] MASK = write_mask(word);
      localparam [31:0] RESET = reset_image(word);

      wire [31:0] current = shadow_reg[32*word+:32];

      always @(posedge aclk) begin
        if (!aresetn) begin
          shadow_reg[32*word+:32] <= RESET;
        end else if (write_hit[word]) begin
          shadow_reg[32*word+:32] <= ((current & ~byte_mask) | (wr_data & byte_mask)) & MASK;
        end
      end
    end
  endgenerate

  // Name the shadow words. Their reserved bits are always zero and not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] geom_word = shadow_reg[32*GEOM_AT+:32];
  wire [31:0] format_word = shadow_reg[32*FORMAT_AT+:32];
  wire [31:0] clip_word = shadow_reg[32*CLIP_AT+:32];
  wire [31:0] black0_word = shadow_reg[32*BLACK0_AT+:32];
  wire [31:0] black1_word = shadow_reg[32*BLACK1_AT+:32];
  wire [31:0] expo_word = shadow_reg[32*EXPO_AT+:32];
  wire [31:0] base_lo_word = shadow_reg[32*BASE_LO_AT+:32];
  wire [31:0] base_hi_word = shadow_reg[32*BASE_HI_AT+:32];
  wire [31:0] pitch_word = shadow_reg[32*PITCH_AT+:32];
  wire [31:0] stride_word = shadow_reg[32*STRIDE_AT+:32];
  wire [31:0] ring_word = shadow_reg[32*RING_AT+:32];
  wire [31:0] out_word = shadow_reg[32*OUT_AT+:32];
  /* verilator lint_on UNUSEDSIGNAL */

  // Clamp the geometry that a frame takes into the specified range
  wire [X_W-3:0] width_beats = geom_word[`DPL_HDR_REG_GEOM_WIDTH_MSB:`DPL_HDR_REG_GEOM_WIDTH_LSB+2];
  wire [Y_W-1:0] height_field =
      geom_word[`DPL_HDR_REG_GEOM_HEIGHT_MSB:`DPL_HDR_REG_GEOM_HEIGHT_LSB];
  reg [X_W-1:0] shadow_width;
  reg [Y_W-1:0] shadow_height;

  always @(*) begin
    shadow_width = {width_beats, 2'b00};
    if (shadow_width < WIDTH_MIN) begin
      shadow_width = WIDTH_MIN;
    end else if (shadow_width > WIDTH_MAX) begin
      shadow_width = WIDTH_MAX;
    end

    shadow_height = height_field;
    if (shadow_height < HEIGHT_MIN) begin
      shadow_height = HEIGHT_MIN;
    end else if (shadow_height > HEIGHT_MAX) begin
      shadow_height = HEIGHT_MAX;
    end
  end

  // Decode the remaining fields
  wire [1:0] bits_field = format_word[`DPL_HDR_REG_FORMAT_BITS_MSB:`DPL_HDR_REG_FORMAT_BITS_LSB];
  wire [1:0] shadow_bits = (bits_field == 2'd3) ? `DPL_HDR_REG_FORMAT_BITS_12 : bits_field;

  wire [BLACK_W*4-1:0] shadow_black = {
    black1_word[`DPL_HDR_REG_BLACK_HI_SHIFT+:BLACK_W],
    black1_word[`DPL_HDR_REG_BLACK_LO_SHIFT+:BLACK_W],
    black0_word[`DPL_HDR_REG_BLACK_HI_SHIFT+:BLACK_W],
    black0_word[`DPL_HDR_REG_BLACK_LO_SHIFT+:BLACK_W]
  };

  wire [2:0] count_field = expo_word[`DPL_HDR_REG_EXPO_COUNT_MSB:`DPL_HDR_REG_EXPO_COUNT_LSB];
  wire counted_field = expo_word[`DPL_HDR_REG_EXPO_SOURCE_COUNT_BIT];
  wire [1:0] first_field = expo_word[`DPL_HDR_REG_EXPO_FIRST_MSB:`DPL_HDR_REG_EXPO_FIRST_LSB];
  wire [CONF_W-1:0] cmax_field = expo_word[`DPL_HDR_REG_EXPO_C_MAX_MSB:`DPL_HDR_REG_EXPO_C_MAX_LSB];
  wire [CONF_W-1:0] shadow_cmax = (cmax_field == {CONF_W{1'b0}}) ? 6'd1 : cmax_field;

  reg [`DPL_HDR_GAINS_W-1:0] shadow_gain;
  reg [`DPL_HDR_WEIGHTS_W-1:0] shadow_weight;
  reg [`DPL_HDR_NOISES_W-1:0] shadow_noise;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < EXPOS; entry = entry + 1) begin
      shadow_gain[GAIN_W*entry+:GAIN_W] = shadow_reg[32*(GAIN0_AT+entry)+:GAIN_W];
    end
    for (entry = 0; entry < WEIGHT_REGS; entry = entry + 1) begin
      shadow_weight[32*entry+:32] = shadow_reg[32*(WEIGHT0_AT+entry)+:32];
    end
    for (entry = 0; entry < NOISE_REGS; entry = entry + 1) begin
      shadow_noise[2*NOISE_W*entry+:NOISE_W] =
          shadow_reg[32*(NOISE0_AT+entry)+NOISE_LO_SHIFT+:NOISE_W];
      shadow_noise[2*NOISE_W*entry+NOISE_W+:NOISE_W] =
          shadow_reg[32*(NOISE0_AT+entry)+NOISE_HI_SHIFT+:NOISE_W];
    end
  end

  wire [ADDR_W-1:0] shadow_base = {base_hi_word[ADDR_W-33:0], base_lo_word};
  wire [PITCH_W-1:0] shadow_pitch = pitch_word;
  wire [STRIDE_W-1:0] shadow_stride = stride_word[STRIDE_W-1:0];
  wire [1:0] ring_field = ring_word[`DPL_HDR_REG_STATE_RING_MSB:`DPL_HDR_REG_STATE_RING_LSB];

  wire [SHIFT_W-1:0] shift_field = out_word[`DPL_HDR_REG_OUT_SHIFT_MSB:`DPL_HDR_REG_OUT_SHIFT_LSB];
  wire [SHIFT_W-1:0] shadow_shift = (shift_field > SHIFT_MAX) ? SHIFT_MAX : shift_field;

  // Reset values of the active set, all within range
  localparam [31:0] GEOM_RESET = `DPL_HDR_REG_GEOM_RESET;
  localparam [31:0] FORMAT_RESET = `DPL_HDR_REG_FORMAT_RESET;
  localparam [31:0] CLIP_RESET = `DPL_HDR_REG_CLIP_LEVEL_RESET;
  localparam [31:0] EXPO_RESET = `DPL_HDR_REG_EXPO_RESET;
  localparam [31:0] GAIN_RESET = `DPL_HDR_REG_GAIN_RESET;
  localparam [31:0] WEIGHT_RESET = `DPL_HDR_REG_WEIGHT_RESET;
  localparam [31:0] RING_RESET = `DPL_HDR_REG_STATE_RING_RESET;
  localparam [31:0] OUT_RESET = `DPL_HDR_REG_OUT_RESET;
  localparam [31:0] CTRL_RESET = `DPL_HDR_REG_CTRL_RESET;

  // Active copies that only the restart test and the next frame's tags read
  reg [31:0] act_geom_word;
  reg [1:0] act_ring;
  reg [2:0] act_expo_count;
  reg act_expo_counted;
  reg [1:0] act_expo_first;

  // Take the shadow set at a start of frame while a commit is pending. A
  // commit written in the same cycle stays pending for the next frame.
  wire commit_write = wr_en && (wr_addr == `DPL_HDR_REG_COMMIT) && wr_strb[0] &&
      wr_data[`DPL_HDR_REG_COMMIT_GO_BIT];
  wire take = fe_sof_take && pending;

  always @(posedge aclk) begin
    if (!aresetn) begin
      pending <= 1'b0;
    end else begin
      pending <= commit_write || (pending && !fe_sof_take);
    end
  end

  assign commit_taken = take;

  // Offer the set that the next frame will take
  wire layout_change = (geom_word != act_geom_word) || (shadow_base != act_base) ||
      (shadow_pitch != act_pitch) || (shadow_stride != act_stride) || (ring_field != act_ring);

  assign nxt_width = pending ? shadow_width : act_width;
  assign nxt_height = pending ? shadow_height : act_height;
  assign nxt_expo_count = pending ? count_field : act_expo_count;
  assign nxt_expo_counted = pending ? counted_field : act_expo_counted;
  assign nxt_expo_first = pending ? first_field : act_expo_first;
  assign nxt_ring = pending ? ring_field : act_ring;
  assign nxt_sync = pending && expo_word[`DPL_HDR_REG_EXPO_SYNC_BIT];
  assign nxt_restart = pending && (expo_word[`DPL_HDR_REG_EXPO_RESTART_BIT] || layout_change);

  // Load the active set
  always @(posedge aclk) begin
    if (!aresetn) begin
      act_geom_word <= GEOM_RESET & GEOM_MASK;
      act_width <= GEOM_RESET[`DPL_HDR_REG_GEOM_WIDTH_MSB:`DPL_HDR_REG_GEOM_WIDTH_LSB];
      act_height <= GEOM_RESET[`DPL_HDR_REG_GEOM_HEIGHT_MSB:`DPL_HDR_REG_GEOM_HEIGHT_LSB];
      act_bits <= FORMAT_RESET[`DPL_HDR_REG_FORMAT_BITS_MSB:`DPL_HDR_REG_FORMAT_BITS_LSB];
      act_phase_x <= FORMAT_RESET[`DPL_HDR_REG_FORMAT_PHASE_X_BIT];
      act_phase_y <= FORMAT_RESET[`DPL_HDR_REG_FORMAT_PHASE_Y_BIT];
      act_clip <= CLIP_RESET[PIX_W-1:0];
      act_black <= {`DPL_HDR_BLACKS_W{1'b0}};
      act_expo_count <= EXPO_RESET[`DPL_HDR_REG_EXPO_COUNT_MSB:`DPL_HDR_REG_EXPO_COUNT_LSB];
      act_expo_counted <= EXPO_RESET[`DPL_HDR_REG_EXPO_SOURCE_COUNT_BIT];
      act_expo_first <= EXPO_RESET[`DPL_HDR_REG_EXPO_FIRST_MSB:`DPL_HDR_REG_EXPO_FIRST_LSB];
      act_cmax <= EXPO_RESET[`DPL_HDR_REG_EXPO_C_MAX_MSB:`DPL_HDR_REG_EXPO_C_MAX_LSB];
      act_gain <= {EXPOS{GAIN_RESET[GAIN_W-1:0]}};
      act_weight <= {WEIGHT_REGS{WEIGHT_RESET}};
      act_noise <= {`DPL_HDR_NOISES_W{1'b0}};
      act_base <= {ADDR_W{1'b0}};
      act_pitch <= {PITCH_W{1'b0}};
      act_stride <= {STRIDE_W{1'b0}};
      act_ring <= RING_RESET[`DPL_HDR_REG_STATE_RING_MSB:`DPL_HDR_REG_STATE_RING_LSB];
      act_out_shift <= OUT_RESET[`DPL_HDR_REG_OUT_SHIFT_MSB:`DPL_HDR_REG_OUT_SHIFT_LSB];
      act_out_wide <= OUT_RESET[`DPL_HDR_REG_OUT_WIDE_BIT];
    end else if (take) begin
      act_geom_word <= geom_word;
      act_width <= shadow_width;
      act_height <= shadow_height;
      act_bits <= shadow_bits;
      act_phase_x <= format_word[`DPL_HDR_REG_FORMAT_PHASE_X_BIT];
      act_phase_y <= format_word[`DPL_HDR_REG_FORMAT_PHASE_Y_BIT];
      act_clip <= clip_word[PIX_W-1:0];
      act_black <= shadow_black;
      act_expo_count <= count_field;
      act_expo_counted <= counted_field;
      act_expo_first <= first_field;
      act_cmax <= shadow_cmax;
      act_gain <= shadow_gain;
      act_weight <= shadow_weight;
      act_noise <= shadow_noise;
      act_base <= shadow_base;
      act_pitch <= shadow_pitch;
      act_stride <= shadow_stride;
      act_ring <= ring_field;
      act_out_shift <= shadow_shift;
      act_out_wide <= out_word[`DPL_HDR_REG_OUT_WIDE_BIT];
    end
  end

  // Take the output enable with every start of frame
  always @(posedge aclk) begin
    if (!aresetn) begin
      act_out_enable <= CTRL_RESET[`DPL_HDR_REG_CTRL_OUT_ENABLE_BIT];
    end else if (fe_sof_take) begin
      act_out_enable <= ctrl_out_enable;
    end
  end

endmodule
