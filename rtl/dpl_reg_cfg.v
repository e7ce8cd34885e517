// Shadow, snapshot and active configuration sets

`include "dpl_defs.vh"
`include "dpl_regs.vh"

module dpl_reg_cfg (
    input wire aclk,
    input wire aresetn,

    // Register access
    input  wire        wr_en,
    input  wire [31:0] wr_offset,
    input  wire [31:0] wr_data,
    input  wire [ 3:0] wr_strb,
    input  wire [31:0] rd_offset,
    output reg  [31:0] rd_data,

    // Frame events
    input  wire fe_sof_accept,
    input  wire fe_frame_start,
    output wire pending,
    output wire commit_taken,

    // Active set
    output wire [                `DPL_X_W-1:0] act_width,
    output wire [                `DPL_Y_W-1:0] act_height,
    output wire [                `DPL_X_W-1:0] act_x0,
    output wire [                `DPL_Y_W-2:0] act_y0,
    output wire [                         1:0] act_bits,
    output wire [                         7:0] act_layout,
    output wire [                         1:0] act_dms,
    output wire                                act_half,
    output wire [            4*`DPL_PIX_W-1:0] act_black,
    output wire [                         5:0] act_cal_knots_x,
    output wire [                         5:0] act_cal_knots_y,
    output wire [                         8:0] act_cal_spacing,
    output wire                                act_cal_bank,
    output wire                                act_cal_bypass,
    output wire [                        17:0] act_pol_floor,
    output wire [                         7:0] act_dms_ratio,
    output wire                                act_dpc_static,
    output wire                                act_dpc_dynamic,
    output wire                                act_dpc_bank,
    output wire [                        12:0] act_dpc_count,
    output wire [              `DPL_PIX_W-1:0] act_dpc_hot,
    output wire [              `DPL_PIX_W-1:0] act_dpc_cold,
    output wire [                         7:0] act_map_gain,
    output wire [                         3:0] act_map_shift,
    output wire                                act_map_tone_bank,
    output wire [                        15:0] act_sts_thresh,
    output wire [                         7:0] act_burst_age,
    output wire [   `DPL_SLOTS*`DPL_FMT_W-1:0] act_plane_fmt,
    output wire [  `DPL_SLOTS*`DPL_ADDR_W-1:0] act_plane_base,
    output wire [`DPL_SLOTS*`DPL_STRIDE_W-1:0] act_plane_stride,
    output wire [ `DPL_SLOTS*`DPL_PITCH_W-1:0] act_plane_pitch,

    // Geometry of a frame accepted in this cycle
    output wire [`DPL_X_W-1:0] nxt_width,
    output wire [`DPL_Y_W-1:0] nxt_height,
    output wire [`DPL_X_W-1:0] nxt_x0,
    output wire [`DPL_Y_W-2:0] nxt_y0,

    // List settings and table banks of the frame accepted last
    output wire        list_static,
    output wire        list_bank,
    output wire [12:0] list_count,
    output wire        snap_cal_bank,
    output wire        snap_tone_bank,

    // Table banks of the shadow set
    output wire shadow_dpc_bank,
    output wire shadow_cal_bank,
    output wire shadow_tone_bank
);

  localparam SLOTS = `DPL_SLOTS;
  localparam FMT_W = `DPL_FMT_W;
  localparam ALIGN_W = 5;
  localparam BASE_W = `DPL_ADDR_W - ALIGN_W;
  localparam STRIDE_W = `DPL_STRIDE_W - ALIGN_W;
  localparam PITCH_W = `DPL_PITCH_W - ALIGN_W;
  localparam BASE_LO_W = 32 - ALIGN_W;
  localparam BASE_HI_W = BASE_W - BASE_LO_W;
  localparam PIX_W = `DPL_PIX_W;

  localparam GEOM_W = 2 * `DPL_X_W + 2 * `DPL_Y_W - 1;
  localparam MISC_W = 2 + 8 + 2 + 1 + 4 * PIX_W + 6 + 6 + 9 + 1 + 1 + 18 + 8 + 1 + 1 + 1 + 13 +
      2 * PIX_W + 8 + 4 + 1 + 16 + 8;
  localparam PLANE_W = SLOTS * (FMT_W + BASE_W + STRIDE_W + PITCH_W);
  localparam SET_W = GEOM_W + MISC_W + PLANE_W;

  // Reset images of the multi-field registers
  localparam [31:0] GEOM_SIZE_RESET = 32'h0008_0040;
  localparam [31:0] FORMAT_RESET = 32'h0000_0362;
  localparam [31:0] CAL_RESET = 32'h8100_0202;
  localparam [31:0] DMS_RATIO_RESET = 32'h0000_0018;
  localparam [31:0] DPC_THRESH_RESET = 32'h0FFF_0FFF;
  localparam [31:0] MAP_RESET = 32'h0000_0710;
  localparam [31:0] BURST_AGE_RESET = 32'd64;

  localparam [`DPL_X_W-1:0] WIDTH_RESET =
      GEOM_SIZE_RESET[`DPL_REG_GEOM_WIDTH_MSB:`DPL_REG_GEOM_WIDTH_LSB];
  localparam [`DPL_Y_W-1:0] HEIGHT_RESET =
      GEOM_SIZE_RESET[`DPL_REG_GEOM_HEIGHT_MSB:`DPL_REG_GEOM_HEIGHT_LSB];
  localparam [1:0] BITS_RESET = FORMAT_RESET[`DPL_REG_FORMAT_BITS_MSB:`DPL_REG_FORMAT_BITS_LSB];
  localparam [7:0] LAYOUT_RESET =
      FORMAT_RESET[`DPL_REG_FORMAT_LAYOUT_MSB:`DPL_REG_FORMAT_LAYOUT_LSB];
  localparam [1:0] DMS_RESET = FORMAT_RESET[`DPL_REG_FORMAT_DMS_MSB:`DPL_REG_FORMAT_DMS_LSB];
  localparam HALF_RESET = FORMAT_RESET[`DPL_REG_FORMAT_HALF_BIT];
  localparam [5:0] KNOTS_X_RESET = CAL_RESET[`DPL_REG_CAL_KNOTS_X_MSB:`DPL_REG_CAL_KNOTS_X_LSB];
  localparam [5:0] KNOTS_Y_RESET = CAL_RESET[`DPL_REG_CAL_KNOTS_Y_MSB:`DPL_REG_CAL_KNOTS_Y_LSB];
  localparam [8:0] SPACING_RESET = CAL_RESET[`DPL_REG_CAL_SPACING_MSB:`DPL_REG_CAL_SPACING_LSB];
  localparam CAL_BANK_RESET = CAL_RESET[`DPL_REG_CAL_BANK_BIT];
  localparam BYPASS_RESET = CAL_RESET[`DPL_REG_CAL_BYPASS_BIT];
  localparam [7:0] RATIO_RESET = DMS_RATIO_RESET[`DPL_REG_DMS_RATIO_MSB:`DPL_REG_DMS_RATIO_LSB];
  localparam [PIX_W-1:0] HOT_RESET = DPC_THRESH_RESET[`DPL_REG_DPC_HOT_SHIFT+:PIX_W];
  localparam [PIX_W-1:0] COLD_RESET = DPC_THRESH_RESET[`DPL_REG_DPC_COLD_SHIFT+:PIX_W];
  localparam [7:0] GAIN_RESET = MAP_RESET[`DPL_REG_MAP_GAIN_MSB:`DPL_REG_MAP_GAIN_LSB];
  localparam [3:0] SHIFT_RESET = MAP_RESET[`DPL_REG_MAP_SHIFT_MSB:`DPL_REG_MAP_SHIFT_LSB];
  localparam TONE_BANK_RESET = MAP_RESET[`DPL_REG_MAP_TONE_BANK_BIT];
  localparam [7:0] AGE_RESET = BURST_AGE_RESET[`DPL_REG_BURST_AGE_MSB:`DPL_REG_BURST_AGE_LSB];

  localparam [GEOM_W-1:0] GEOM_RESET = {
    WIDTH_RESET, HEIGHT_RESET, {`DPL_X_W{1'b0}}, {(`DPL_Y_W - 1) {1'b0}}
  };
  localparam [MISC_W-1:0] MISC_RESET = {
    BITS_RESET,
    LAYOUT_RESET,
    DMS_RESET,
    HALF_RESET,
    {(4 * PIX_W) {1'b0}},
    KNOTS_X_RESET,
    KNOTS_Y_RESET,
    SPACING_RESET,
    CAL_BANK_RESET,
    BYPASS_RESET,
    18'd0,
    RATIO_RESET,
    3'b000,
    13'd0,
    HOT_RESET,
    COLD_RESET,
    GAIN_RESET,
    SHIFT_RESET,
    TONE_BANK_RESET,
    16'd0,
    AGE_RESET
  };
  localparam [SET_W-1:0] SET_RESET = {GEOM_RESET, MISC_RESET, {PLANE_W{1'b0}}};

  // Shadow registers
  reg [`DPL_X_W-1:0] width_reg;
  reg [`DPL_Y_W-1:0] height_reg;
  reg [`DPL_X_W-1:0] x0_reg;
  reg [`DPL_Y_W-2:0] y0_reg;
  reg [1:0] bits_reg;
  reg [7:0] layout_reg;
  reg [1:0] dms_reg;
  reg half_reg;
  reg [PIX_W-1:0] black_0_reg;
  reg [PIX_W-1:0] black_45_reg;
  reg [PIX_W-1:0] black_90_reg;
  reg [PIX_W-1:0] black_135_reg;
  reg [5:0] knots_x_reg;
  reg [5:0] knots_y_reg;
  reg [8:0] spacing_reg;
  reg cal_bank_reg;
  reg bypass_reg;
  reg [17:0] floor_reg;
  reg [7:0] ratio_reg;
  reg dpc_static_reg;
  reg dpc_dynamic_reg;
  reg dpc_bank_reg;
  reg [12:0] dpc_count_reg;
  reg [PIX_W-1:0] hot_reg;
  reg [PIX_W-1:0] cold_reg;
  reg [7:0] gain_reg;
  reg [3:0] shift_reg;
  reg tone_bank_reg;
  reg [15:0] sts_thresh_reg;
  reg [7:0] age_reg;
  reg [SLOTS*FMT_W-1:0] fmt_reg;
  reg [SLOTS*BASE_W-1:0] base_reg;
  reg [SLOTS*STRIDE_W-1:0] stride_reg;
  reg [SLOTS*PITCH_W-1:0] pitch_reg;

  // Register images
  reg [31:0] geom_size_image;
  reg [31:0] geom_roi_image;
  reg [31:0] format_image;
  reg [31:0] black_0_45_image;
  reg [31:0] black_90_135_image;
  reg [31:0] cal_image;
  reg [31:0] floor_image;
  reg [31:0] ratio_image;
  reg [31:0] dpc_image;
  reg [31:0] dpc_thresh_image;
  reg [31:0] map_image;
  reg [31:0] sts_thresh_image;
  reg [31:0] age_image;
  reg [32*SLOTS-1:0] fmt_image;
  reg [32*SLOTS-1:0] addr_lo_image;
  reg [32*SLOTS-1:0] addr_hi_image;
  reg [32*SLOTS-1:0] stride_image;
  reg [32*SLOTS-1:0] pitch_image;

  // Sets and commit state
  reg pending_reg;
  reg [SET_W-1:0] snapshot_reg;
  reg [SET_W-1:0] active_reg;
  reg [GEOM_W-1:0] nxt_geom_reg;

  wire [31:0] byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [31:0] strobed_data = wr_data & byte_mask;

  integer slot;

  // Form the register images
  always @(*) begin
    geom_size_image = 32'd0;
    geom_size_image[`DPL_REG_GEOM_WIDTH_MSB:`DPL_REG_GEOM_WIDTH_LSB] = width_reg;
    geom_size_image[`DPL_REG_GEOM_HEIGHT_MSB:`DPL_REG_GEOM_HEIGHT_LSB] = height_reg;

    geom_roi_image = 32'd0;
    geom_roi_image[`DPL_REG_GEOM_X0_MSB:`DPL_REG_GEOM_X0_LSB] = x0_reg;
    geom_roi_image[`DPL_REG_GEOM_Y0_MSB:`DPL_REG_GEOM_Y0_LSB] = y0_reg;

    format_image = 32'd0;
    format_image[`DPL_REG_FORMAT_BITS_MSB:`DPL_REG_FORMAT_BITS_LSB] = bits_reg;
    format_image[`DPL_REG_FORMAT_LAYOUT_MSB:`DPL_REG_FORMAT_LAYOUT_LSB] = layout_reg;
    format_image[`DPL_REG_FORMAT_DMS_MSB:`DPL_REG_FORMAT_DMS_LSB] = dms_reg;
    format_image[`DPL_REG_FORMAT_HALF_BIT] = half_reg;

    black_0_45_image = 32'd0;
    black_0_45_image[`DPL_REG_BLACK_LO_SHIFT+:PIX_W] = black_0_reg;
    black_0_45_image[`DPL_REG_BLACK_HI_SHIFT+:PIX_W] = black_45_reg;

    black_90_135_image = 32'd0;
    black_90_135_image[`DPL_REG_BLACK_LO_SHIFT+:PIX_W] = black_90_reg;
    black_90_135_image[`DPL_REG_BLACK_HI_SHIFT+:PIX_W] = black_135_reg;

    cal_image = 32'd0;
    cal_image[`DPL_REG_CAL_KNOTS_X_MSB:`DPL_REG_CAL_KNOTS_X_LSB] = knots_x_reg;
    cal_image[`DPL_REG_CAL_KNOTS_Y_MSB:`DPL_REG_CAL_KNOTS_Y_LSB] = knots_y_reg;
    cal_image[`DPL_REG_CAL_SPACING_MSB:`DPL_REG_CAL_SPACING_LSB] = spacing_reg;
    cal_image[`DPL_REG_CAL_BANK_BIT] = cal_bank_reg;
    cal_image[`DPL_REG_CAL_BYPASS_BIT] = bypass_reg;

    floor_image = 32'd0;
    floor_image[`DPL_REG_POL_FLOOR_MSB:`DPL_REG_POL_FLOOR_LSB] = floor_reg;

    ratio_image = 32'd0;
    ratio_image[`DPL_REG_DMS_RATIO_MSB:`DPL_REG_DMS_RATIO_LSB] = ratio_reg;

    dpc_image = 32'd0;
    dpc_image[`DPL_REG_DPC_STATIC_EN_BIT] = dpc_static_reg;
    dpc_image[`DPL_REG_DPC_DYNAMIC_EN_BIT] = dpc_dynamic_reg;
    dpc_image[`DPL_REG_DPC_BANK_BIT] = dpc_bank_reg;
    dpc_image[`DPL_REG_DPC_COUNT_MSB:`DPL_REG_DPC_COUNT_LSB] = dpc_count_reg;

    dpc_thresh_image = 32'd0;
    dpc_thresh_image[`DPL_REG_DPC_HOT_SHIFT+:PIX_W] = hot_reg;
    dpc_thresh_image[`DPL_REG_DPC_COLD_SHIFT+:PIX_W] = cold_reg;

    map_image = 32'd0;
    map_image[`DPL_REG_MAP_GAIN_MSB:`DPL_REG_MAP_GAIN_LSB] = gain_reg;
    map_image[`DPL_REG_MAP_SHIFT_MSB:`DPL_REG_MAP_SHIFT_LSB] = shift_reg;
    map_image[`DPL_REG_MAP_TONE_BANK_BIT] = tone_bank_reg;

    sts_thresh_image = 32'd0;
    sts_thresh_image[`DPL_REG_STS_THRESH_MSB:`DPL_REG_STS_THRESH_LSB] = sts_thresh_reg;

    age_image = 32'd0;
    age_image[`DPL_REG_BURST_AGE_MSB:`DPL_REG_BURST_AGE_LSB] = age_reg;

    fmt_image = {(32 * SLOTS) {1'b0}};
    addr_lo_image = {(32 * SLOTS) {1'b0}};
    addr_hi_image = {(32 * SLOTS) {1'b0}};
    stride_image = {(32 * SLOTS) {1'b0}};
    pitch_image = {(32 * SLOTS) {1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      fmt_image[32*slot+`DPL_REG_PLANE_FMT_LSB+:FMT_W] = fmt_reg[FMT_W*slot+:FMT_W];
      addr_lo_image[32*slot+ALIGN_W+:BASE_LO_W] = base_reg[BASE_W*slot+:BASE_LO_W];
      addr_hi_image[32*slot+`DPL_REG_PLANE_ADDR_HI_LSB+:BASE_HI_W] =
          base_reg[BASE_W*slot+BASE_LO_W+:BASE_HI_W];
      stride_image[32*slot+`DPL_REG_PLANE_STRIDE_LSB+:STRIDE_W] =
          stride_reg[STRIDE_W*slot+:STRIDE_W];
      pitch_image[32*slot+`DPL_REG_PLANE_ALIGN_LSB+:PITCH_W] = pitch_reg[PITCH_W*slot+:PITCH_W];
    end
  end

  // Order the images and their offsets alike
  localparam SCALARS = 13;
  localparam REGS = SCALARS + 5 * SLOTS;

  wire [32*REGS-1:0] image_bus = {
    pitch_image,
    stride_image,
    addr_hi_image,
    addr_lo_image,
    fmt_image,
    age_image,
    sts_thresh_image,
    map_image,
    dpc_thresh_image,
    dpc_image,
    ratio_image,
    floor_image,
    cal_image,
    black_90_135_image,
    black_0_45_image,
    format_image,
    geom_roi_image,
    geom_size_image
  };

  wire [32*REGS-1:0] offset_bus;

  assign offset_bus[0+:32]   = `DPL_REG_GEOM_SIZE;
  assign offset_bus[32+:32]  = `DPL_REG_GEOM_ROI;
  assign offset_bus[64+:32]  = `DPL_REG_FORMAT;
  assign offset_bus[96+:32]  = `DPL_REG_BLACK_0_45;
  assign offset_bus[128+:32] = `DPL_REG_BLACK_90_135;
  assign offset_bus[160+:32] = `DPL_REG_CAL;
  assign offset_bus[192+:32] = `DPL_REG_POL_FLOOR;
  assign offset_bus[224+:32] = `DPL_REG_DMS_RATIO;
  assign offset_bus[256+:32] = `DPL_REG_DPC;
  assign offset_bus[288+:32] = `DPL_REG_DPC_THRESH;
  assign offset_bus[320+:32] = `DPL_REG_MAP;
  assign offset_bus[352+:32] = `DPL_REG_STS_THRESH;
  assign offset_bus[384+:32] = `DPL_REG_BURST_AGE;

  genvar plane;
  generate
    for (plane = 0; plane < SLOTS; plane = plane + 1) begin : g_offset
      localparam [31:0] PLANE = plane;
      localparam FMT_AT = 32 * (SCALARS + plane);
      localparam LO_AT = FMT_AT + 32 * SLOTS;
      localparam HI_AT = LO_AT + 32 * SLOTS;
      localparam STRIDE_AT = HI_AT + 32 * SLOTS;
      localparam PITCH_AT = STRIDE_AT + 32 * SLOTS;

      assign offset_bus[FMT_AT+:32] = `DPL_REG_PLANE_FMT(PLANE);
      assign offset_bus[LO_AT+:32] = `DPL_REG_PLANE_ADDR_LO(PLANE);
      assign offset_bus[HI_AT+:32] = `DPL_REG_PLANE_ADDR_HI(PLANE);
      assign offset_bus[STRIDE_AT+:32] = `DPL_REG_PLANE_STRIDE(PLANE);
      assign offset_bus[PITCH_AT+:32] = `DPL_REG_PLANE_PITCH(PLANE);
    end
  endgenerate

  // Select the image at the read and at the write offset
  reg     [REGS-1:0] read_hit;
  reg     [REGS-1:0] write_hit;
  reg     [    31:0] old_image;
  integer            index;

  always @(*) begin
    rd_data   = 32'd0;
    old_image = 32'd0;
    for (index = 0; index < REGS; index = index + 1) begin
      read_hit[index]  = (rd_offset == offset_bus[32*index+:32]);
      write_hit[index] = (wr_offset == offset_bus[32*index+:32]);
      rd_data          = rd_data | ({32{read_hit[index]}} & image_bus[32*index+:32]);
      old_image        = old_image | ({32{write_hit[index]}} & image_bus[32*index+:32]);
    end
  end

  // Merge the write into the image under its byte strobes
  wire [31:0] write_word = (old_image & ~byte_mask) | strobed_data;
  wire [SLOTS-1:0] fmt_write = write_hit[SCALARS+:SLOTS];
  wire [SLOTS-1:0] addr_lo_write = write_hit[SCALARS+SLOTS+:SLOTS];
  wire [SLOTS-1:0] addr_hi_write = write_hit[SCALARS+2*SLOTS+:SLOTS];
  wire [SLOTS-1:0] stride_write = write_hit[SCALARS+3*SLOTS+:SLOTS];
  wire [SLOTS-1:0] pitch_write = write_hit[SCALARS+4*SLOTS+:SLOTS];

  // Write the shadow registers
  always @(posedge aclk) begin
    if (!aresetn) begin
      width_reg       <= WIDTH_RESET;
      height_reg      <= HEIGHT_RESET;
      x0_reg          <= {`DPL_X_W{1'b0}};
      y0_reg          <= {(`DPL_Y_W - 1) {1'b0}};
      bits_reg        <= BITS_RESET;
      layout_reg      <= LAYOUT_RESET;
      dms_reg         <= DMS_RESET;
      half_reg        <= HALF_RESET;
      black_0_reg     <= {PIX_W{1'b0}};
      black_45_reg    <= {PIX_W{1'b0}};
      black_90_reg    <= {PIX_W{1'b0}};
      black_135_reg   <= {PIX_W{1'b0}};
      knots_x_reg     <= KNOTS_X_RESET;
      knots_y_reg     <= KNOTS_Y_RESET;
      spacing_reg     <= SPACING_RESET;
      cal_bank_reg    <= CAL_BANK_RESET;
      bypass_reg      <= BYPASS_RESET;
      floor_reg       <= 18'd0;
      ratio_reg       <= RATIO_RESET;
      dpc_static_reg  <= 1'b0;
      dpc_dynamic_reg <= 1'b0;
      dpc_bank_reg    <= 1'b0;
      dpc_count_reg   <= 13'd0;
      hot_reg         <= HOT_RESET;
      cold_reg        <= COLD_RESET;
      gain_reg        <= GAIN_RESET;
      shift_reg       <= SHIFT_RESET;
      tone_bank_reg   <= TONE_BANK_RESET;
      sts_thresh_reg  <= 16'd0;
      age_reg         <= AGE_RESET;
      fmt_reg         <= {(SLOTS * FMT_W) {1'b0}};
      base_reg        <= {(SLOTS * BASE_W) {1'b0}};
      stride_reg      <= {(SLOTS * STRIDE_W) {1'b0}};
      pitch_reg       <= {(SLOTS * PITCH_W) {1'b0}};
    end else if (wr_en) begin
      case (wr_offset)
        `DPL_REG_GEOM_SIZE: begin
          width_reg  <= write_word[`DPL_REG_GEOM_WIDTH_MSB:`DPL_REG_GEOM_WIDTH_LSB];
          height_reg <= write_word[`DPL_REG_GEOM_HEIGHT_MSB:`DPL_REG_GEOM_HEIGHT_LSB];
        end
        `DPL_REG_GEOM_ROI: begin
          x0_reg <= write_word[`DPL_REG_GEOM_X0_MSB:`DPL_REG_GEOM_X0_LSB];
          y0_reg <= write_word[`DPL_REG_GEOM_Y0_MSB:`DPL_REG_GEOM_Y0_LSB];
        end
        `DPL_REG_FORMAT: begin
          bits_reg   <= write_word[`DPL_REG_FORMAT_BITS_MSB:`DPL_REG_FORMAT_BITS_LSB];
          layout_reg <= write_word[`DPL_REG_FORMAT_LAYOUT_MSB:`DPL_REG_FORMAT_LAYOUT_LSB];
          dms_reg    <= write_word[`DPL_REG_FORMAT_DMS_MSB:`DPL_REG_FORMAT_DMS_LSB];
          half_reg   <= write_word[`DPL_REG_FORMAT_HALF_BIT];
        end
        `DPL_REG_BLACK_0_45: begin
          black_0_reg  <= write_word[`DPL_REG_BLACK_LO_SHIFT+:PIX_W];
          black_45_reg <= write_word[`DPL_REG_BLACK_HI_SHIFT+:PIX_W];
        end
        `DPL_REG_BLACK_90_135: begin
          black_90_reg  <= write_word[`DPL_REG_BLACK_LO_SHIFT+:PIX_W];
          black_135_reg <= write_word[`DPL_REG_BLACK_HI_SHIFT+:PIX_W];
        end
        `DPL_REG_CAL: begin
          knots_x_reg  <= write_word[`DPL_REG_CAL_KNOTS_X_MSB:`DPL_REG_CAL_KNOTS_X_LSB];
          knots_y_reg  <= write_word[`DPL_REG_CAL_KNOTS_Y_MSB:`DPL_REG_CAL_KNOTS_Y_LSB];
          spacing_reg  <= write_word[`DPL_REG_CAL_SPACING_MSB:`DPL_REG_CAL_SPACING_LSB];
          cal_bank_reg <= write_word[`DPL_REG_CAL_BANK_BIT];
          bypass_reg   <= write_word[`DPL_REG_CAL_BYPASS_BIT];
        end
        `DPL_REG_POL_FLOOR: begin
          floor_reg <= write_word[`DPL_REG_POL_FLOOR_MSB:`DPL_REG_POL_FLOOR_LSB];
        end
        `DPL_REG_DMS_RATIO: begin
          ratio_reg <= write_word[`DPL_REG_DMS_RATIO_MSB:`DPL_REG_DMS_RATIO_LSB];
        end
        `DPL_REG_DPC: begin
          dpc_static_reg  <= write_word[`DPL_REG_DPC_STATIC_EN_BIT];
          dpc_dynamic_reg <= write_word[`DPL_REG_DPC_DYNAMIC_EN_BIT];
          dpc_bank_reg    <= write_word[`DPL_REG_DPC_BANK_BIT];
          dpc_count_reg   <= write_word[`DPL_REG_DPC_COUNT_MSB:`DPL_REG_DPC_COUNT_LSB];
        end
        `DPL_REG_DPC_THRESH: begin
          hot_reg  <= write_word[`DPL_REG_DPC_HOT_SHIFT+:PIX_W];
          cold_reg <= write_word[`DPL_REG_DPC_COLD_SHIFT+:PIX_W];
        end
        `DPL_REG_MAP: begin
          gain_reg      <= write_word[`DPL_REG_MAP_GAIN_MSB:`DPL_REG_MAP_GAIN_LSB];
          shift_reg     <= write_word[`DPL_REG_MAP_SHIFT_MSB:`DPL_REG_MAP_SHIFT_LSB];
          tone_bank_reg <= write_word[`DPL_REG_MAP_TONE_BANK_BIT];
        end
        `DPL_REG_STS_THRESH: begin
          sts_thresh_reg <= write_word[`DPL_REG_STS_THRESH_MSB:`DPL_REG_STS_THRESH_LSB];
        end
        `DPL_REG_BURST_AGE: begin
          age_reg <= write_word[`DPL_REG_BURST_AGE_MSB:`DPL_REG_BURST_AGE_LSB];
        end
        default: begin
        end
      endcase

      for (index = 0; index < SLOTS; index = index + 1) begin
        if (fmt_write[index]) begin
          fmt_reg[FMT_W*index+:FMT_W] <= write_word[`DPL_REG_PLANE_FMT_LSB+:FMT_W];
        end
        if (addr_lo_write[index]) begin
          base_reg[BASE_W*index+:BASE_LO_W] <= write_word[ALIGN_W+:BASE_LO_W];
        end
        if (addr_hi_write[index]) begin
          base_reg[BASE_W*index+BASE_LO_W+:BASE_HI_W] <=
              write_word[`DPL_REG_PLANE_ADDR_HI_LSB+:BASE_HI_W];
        end
        if (stride_write[index]) begin
          stride_reg[STRIDE_W*index+:STRIDE_W] <= write_word[`DPL_REG_PLANE_STRIDE_LSB+:STRIDE_W];
        end
        if (pitch_write[index]) begin
          pitch_reg[PITCH_W*index+:PITCH_W] <= write_word[`DPL_REG_PLANE_ALIGN_LSB+:PITCH_W];
        end
      end
    end
  end

  // Pack the shadow set in the order of the active outputs
  wire [GEOM_W-1:0] shadow_geom = {width_reg, height_reg, x0_reg, y0_reg};
  wire [SET_W-1:0] shadow_set = {
    shadow_geom,
    bits_reg,
    layout_reg,
    dms_reg,
    half_reg,
    black_135_reg,
    black_90_reg,
    black_45_reg,
    black_0_reg,
    knots_x_reg,
    knots_y_reg,
    spacing_reg,
    cal_bank_reg,
    bypass_reg,
    floor_reg,
    ratio_reg,
    dpc_static_reg,
    dpc_dynamic_reg,
    dpc_bank_reg,
    dpc_count_reg,
    hot_reg,
    cold_reg,
    gain_reg,
    shift_reg,
    tone_bank_reg,
    sts_thresh_reg,
    age_reg,
    fmt_reg,
    base_reg,
    stride_reg,
    pitch_reg
  };

  // Keep the geometry that a frame takes inside the specified range, so that
  // no register value can stall the front end
  function [GEOM_W-1:0] legal_geom;
    input [GEOM_W-1:0] geom;
    reg [`DPL_X_W-1:0] width;
    reg [`DPL_Y_W-1:0] height;
    reg [`DPL_X_W-1:0] x0;
    reg [`DPL_Y_W-2:0] y0;
    begin
      {width, height, x0, y0} = geom;
      width = {width[`DPL_X_W-1:2], 2'b00};
      if (width < `DPL_X_W'd64) width = `DPL_X_W'd64;
      else if (width > `DPL_X_W'd5376) width = `DPL_X_W'd5376;
      if (height < `DPL_Y_W'd8) height = `DPL_Y_W'd8;
      else if (height > `DPL_Y_W'd8192) height = `DPL_Y_W'd8192;
      if (x0 >= width) x0 = width - 1'b1;
      if ({1'b0, y0} >= height) y0 = height[`DPL_Y_W-2:0] - 1'b1;
      legal_geom = {width, height, x0, y0};
    end
  endfunction

  // Take the shadow set at an accepted start of frame. A commit written in the
  // same cycle stays pending for the next frame.
  wire commit_go = strobed_data[`DPL_REG_COMMIT_GO_BIT];
  wire commit_write = wr_en && (wr_offset == `DPL_REG_COMMIT) && commit_go;
  wire take = fe_sof_accept && pending_reg;
  wire pending_next = commit_write || (pending_reg && !fe_sof_accept);
  wire [SET_W-1:0] snapshot_next = take ? {legal_geom(
      shadow_set[SET_W-1-:GEOM_W]
  ), shadow_set[SET_W-GEOM_W-1:0]} : snapshot_reg;

  // The shadow geometry as it stands after this cycle's write
  localparam SIZE_W = `DPL_X_W + `DPL_Y_W;
  localparam ROI_W = GEOM_W - SIZE_W;

  wire size_write = wr_en && (wr_offset == `DPL_REG_GEOM_SIZE);
  wire roi_write = wr_en && (wr_offset == `DPL_REG_GEOM_ROI);
  wire [SIZE_W-1:0] size_written = {
    write_word[`DPL_REG_GEOM_WIDTH_MSB:`DPL_REG_GEOM_WIDTH_LSB],
    write_word[`DPL_REG_GEOM_HEIGHT_MSB:`DPL_REG_GEOM_HEIGHT_LSB]
  };
  wire [ROI_W-1:0] roi_written = {
    write_word[`DPL_REG_GEOM_X0_MSB:`DPL_REG_GEOM_X0_LSB],
    write_word[`DPL_REG_GEOM_Y0_MSB:`DPL_REG_GEOM_Y0_LSB]
  };
  wire [GEOM_W-1:0] shadow_geom_next = {
    size_write ? size_written : shadow_geom[GEOM_W-1-:SIZE_W],
    roi_write ? roi_written : shadow_geom[0+:ROI_W]
  };

  always @(posedge aclk) begin
    if (!aresetn) begin
      pending_reg  <= 1'b0;
      snapshot_reg <= SET_RESET;
      active_reg   <= SET_RESET;
      nxt_geom_reg <= GEOM_RESET;
    end else begin
      pending_reg  <= pending_next;
      snapshot_reg <= snapshot_next;
      if (fe_frame_start) begin
        active_reg <= snapshot_next;
      end
      nxt_geom_reg <= pending_next ? legal_geom(shadow_geom_next) : snapshot_next[SET_W-1-:GEOM_W];
    end
  end

  // Pick the list settings and banks out of the snapshot, counting fields
  // from its end
  localparam TONE_BANK_AT = PLANE_W + 8 + 16;
  localparam DPC_COUNT_AT = TONE_BANK_AT + 1 + 4 + 8 + 2 * PIX_W;
  localparam CAL_BANK_AT = DPC_COUNT_AT + 16 + 8 + 18 + 1;

  assign list_count = snapshot_reg[DPC_COUNT_AT+:13];
  assign list_bank = snapshot_reg[DPC_COUNT_AT+13];
  assign list_static = snapshot_reg[DPC_COUNT_AT+15];
  assign snap_cal_bank = snapshot_reg[CAL_BANK_AT];
  assign snap_tone_bank = snapshot_reg[TONE_BANK_AT];

  assign shadow_dpc_bank = dpc_bank_reg;
  assign shadow_cal_bank = cal_bank_reg;
  assign shadow_tone_bank = tone_bank_reg;

  assign pending = pending_reg;
  assign commit_taken = take;
  assign {nxt_width, nxt_height, nxt_x0, nxt_y0} = nxt_geom_reg;

  // Unpack the active set
  wire                      active_half;
  wire [  SLOTS*BASE_W-1:0] active_base;
  wire [SLOTS*STRIDE_W-1:0] active_stride;
  wire [ SLOTS*PITCH_W-1:0] active_pitch;

  assign {
    act_width,
    act_height,
    act_x0,
    act_y0,
    act_bits,
    act_layout,
    act_dms,
    active_half,
    act_black,
    act_cal_knots_x,
    act_cal_knots_y,
    act_cal_spacing,
    act_cal_bank,
    act_cal_bypass,
    act_pol_floor,
    act_dms_ratio,
    act_dpc_static,
    act_dpc_dynamic,
    act_dpc_bank,
    act_dpc_count,
    act_dpc_hot,
    act_dpc_cold,
    act_map_gain,
    act_map_shift,
    act_map_tone_bank,
    act_sts_thresh,
    act_burst_age,
    act_plane_fmt,
    active_base,
    active_stride,
    active_pitch
  } = active_reg;

  // Decode half resolution for every unit, because HALF acts in superpixel
  // mode only and reads back as written
  assign act_half = active_half && (act_dms == `DPL_DMS_SUPER);

  genvar active_slot;
  generate
    for (active_slot = 0; active_slot < SLOTS; active_slot = active_slot + 1) begin : g_active
      assign act_plane_base[`DPL_ADDR_W*active_slot+:`DPL_ADDR_W] = {
        active_base[BASE_W*active_slot+:BASE_W], {ALIGN_W{1'b0}}
      };
      assign act_plane_stride[`DPL_STRIDE_W*active_slot+:`DPL_STRIDE_W] = {
        active_stride[STRIDE_W*active_slot+:STRIDE_W], {ALIGN_W{1'b0}}
      };
      assign act_plane_pitch[`DPL_PITCH_W*active_slot+:`DPL_PITCH_W] = {
        active_pitch[PITCH_W*active_slot+:PITCH_W], {ALIGN_W{1'b0}}
      };
    end
  endgenerate

endmodule
