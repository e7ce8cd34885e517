// Color-polarization shadow and active sets

`include "dpl_cpd_defs.vh"
`include "dpl_cpd_regs.vh"

module dpl_cpd_reg_set (
    input wire aclk,
    input wire aresetn,

    // Register access
    input  wire                            wr_en,
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0] wr_addr,
    input  wire [                    31:0] wr_data,
    input  wire [                     3:0] wr_strb,
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0] rd_addr,
    output reg  [                    31:0] rd_data,

    // Commit
    input  wire fe_sof_take,
    output reg  pending,
    output wire commit_taken,

    // Geometry of the next frame
    output wire [`DPL_CPD_X_W-1:0] nxt_width,
    output wire [`DPL_CPD_Y_W-1:0] nxt_height,

    // Active set
    output reg [     `DPL_CPD_X_W-1:0] act_width,
    output reg [     `DPL_CPD_Y_W-1:0] act_height,
    output reg [                  1:0] act_bits,
    output reg                         act_mode,
    output reg [   `DPL_CPD_MAP_W-1:0] act_map,
    output reg [`DPL_CPD_BLACKS_W-1:0] act_black,
    output reg [ `DPL_CPD_GAINS_W-1:0] act_gain
);

  localparam AW = `DPL_CPD_AXIL_ADDR_W;
  localparam X_W = `DPL_CPD_X_W;
  localparam Y_W = `DPL_CPD_Y_W;
  localparam BLACK_W = `DPL_CPD_BLACK_W;
  localparam GAIN_W = `DPL_CPD_GAIN_W;

  // Word index of each shadow register in its block
  localparam GEOM_AT = (`DPL_CPD_REG_GEOM >> 2) % 8;
  localparam FORMAT_AT = (`DPL_CPD_REG_FORMAT >> 2) % 8;
  localparam MAP0_AT = (`DPL_CPD_REG_MAP0 >> 2) % 8;
  localparam MAP1_AT = (`DPL_CPD_REG_MAP1 >> 2) % 8;
  localparam BLACK0_AT = (`DPL_CPD_REG_BLACK0 >> 2) % 8;
  localparam BLACK1_AT = (`DPL_CPD_REG_BLACK1 >> 2) % 8;
  localparam WB0_AT = (`DPL_CPD_REG_WB0 >> 2) % 8;
  localparam WB1_AT = (`DPL_CPD_REG_WB1 >> 2) % 8;

  // Frame size limits
  localparam [X_W-1:0] WIDTH_MIN = 13'd64;
  localparam [X_W-1:0] WIDTH_MAX = 13'd5376;
  localparam [Y_W-1:0] HEIGHT_MIN = 14'd8;
  localparam [Y_W-1:0] HEIGHT_MAX = 14'd8192;

  // Reset images
  localparam [31:0] GEOM_RESET = `DPL_CPD_REG_GEOM_RESET;
  localparam [31:0] FORMAT_RESET = `DPL_CPD_REG_FORMAT_RESET;
  localparam [31:0] MAP0_RESET = `DPL_CPD_REG_MAP0_RESET;
  localparam [31:0] MAP1_RESET = `DPL_CPD_REG_MAP1_RESET;
  localparam [31:0] WB0_RESET = `DPL_CPD_REG_WB0_RESET;
  localparam [31:0] WB1_RESET = `DPL_CPD_REG_WB1_RESET;

  localparam [X_W-1:0] WIDTH_RESET =
      GEOM_RESET[`DPL_CPD_REG_GEOM_WIDTH_MSB:`DPL_CPD_REG_GEOM_WIDTH_LSB];
  localparam [Y_W-1:0] HEIGHT_RESET =
      GEOM_RESET[`DPL_CPD_REG_GEOM_HEIGHT_MSB:`DPL_CPD_REG_GEOM_HEIGHT_LSB];
  localparam [1:0] BITS_RESET =
      FORMAT_RESET[`DPL_CPD_REG_FORMAT_BITS_MSB:`DPL_CPD_REG_FORMAT_BITS_LSB];
  localparam MODE_RESET = FORMAT_RESET[`DPL_CPD_REG_FORMAT_MODE_BIT];
  localparam [GAIN_W-1:0] GAIN_R_RESET = WB0_RESET[`DPL_CPD_REG_WB_LO_SHIFT+:GAIN_W];
  localparam [GAIN_W-1:0] GAIN_G_RESET = WB0_RESET[`DPL_CPD_REG_WB_HI_SHIFT+:GAIN_W];
  localparam [GAIN_W-1:0] GAIN_B_RESET = WB1_RESET[`DPL_CPD_REG_WB_LO_SHIFT+:GAIN_W];

  // Shadow registers
  reg [    X_W-1:0] width_reg;
  reg [    Y_W-1:0] height_reg;
  reg [        1:0] bits_reg;
  reg               mode_reg;
  reg [       31:0] map0_reg;
  reg [       31:0] map1_reg;
  reg [BLACK_W-1:0] black_r_reg;
  reg [BLACK_W-1:0] black_gr_reg;
  reg [BLACK_W-1:0] black_gb_reg;
  reg [BLACK_W-1:0] black_b_reg;
  reg [ GAIN_W-1:0] gain_r_reg;
  reg [ GAIN_W-1:0] gain_g_reg;
  reg [ GAIN_W-1:0] gain_b_reg;

  // Form the register images
  reg [       31:0] geom_image;
  reg [       31:0] format_image;
  reg [       31:0] black0_image;
  reg [       31:0] black1_image;
  reg [       31:0] wb0_image;
  reg [       31:0] wb1_image;

  always @(*) begin
    geom_image = 32'd0;
    geom_image[`DPL_CPD_REG_GEOM_WIDTH_MSB:`DPL_CPD_REG_GEOM_WIDTH_LSB] = width_reg;
    geom_image[`DPL_CPD_REG_GEOM_HEIGHT_MSB:`DPL_CPD_REG_GEOM_HEIGHT_LSB] = height_reg;

    format_image = 32'd0;
    format_image[`DPL_CPD_REG_FORMAT_BITS_MSB:`DPL_CPD_REG_FORMAT_BITS_LSB] = bits_reg;
    format_image[`DPL_CPD_REG_FORMAT_MODE_BIT] = mode_reg;

    black0_image = 32'd0;
    black0_image[`DPL_CPD_REG_BLACK_LO_SHIFT+:BLACK_W] = black_r_reg;
    black0_image[`DPL_CPD_REG_BLACK_HI_SHIFT+:BLACK_W] = black_gr_reg;

    black1_image = 32'd0;
    black1_image[`DPL_CPD_REG_BLACK_LO_SHIFT+:BLACK_W] = black_gb_reg;
    black1_image[`DPL_CPD_REG_BLACK_HI_SHIFT+:BLACK_W] = black_b_reg;

    wb0_image = 32'd0;
    wb0_image[`DPL_CPD_REG_WB_LO_SHIFT+:GAIN_W] = gain_r_reg;
    wb0_image[`DPL_CPD_REG_WB_HI_SHIFT+:GAIN_W] = gain_g_reg;

    wb1_image = 32'd0;
    wb1_image[`DPL_CPD_REG_WB_LO_SHIFT+:GAIN_W] = gain_b_reg;
  end

  // The shadow registers fill one aligned block of eight words, so the low
  // address bits index the images
  localparam SHADOW_REGS = 8;
  localparam INDEX_W = 3;
  localparam [AW-1:0] SHADOW_BASE = `DPL_CPD_REG_GEOM;

  wire [32*SHADOW_REGS-1:0] image_bus = {
    wb1_image, wb0_image, black1_image, black0_image, map1_reg, map0_reg, format_image, geom_image
  };

  wire [INDEX_W-1:0] rd_index = rd_addr[2+:INDEX_W];
  wire [INDEX_W-1:0] wr_index = wr_addr[2+:INDEX_W];
  wire rd_hit = (rd_addr[AW-1:2+INDEX_W] == SHADOW_BASE[AW-1:2+INDEX_W]) && (rd_addr[1:0] == 2'b00);
  wire wr_hit = (wr_addr[AW-1:2+INDEX_W] == SHADOW_BASE[AW-1:2+INDEX_W]) && (wr_addr[1:0] == 2'b00);
  wire [31:0] old_image = image_bus[{wr_index, 5'd0}+:32];

  always @(*) begin
    rd_data = rd_hit ? image_bus[{rd_index, 5'd0}+:32] : 32'd0;
  end

  // Merge the write into the image under its byte strobes
  wire [31:0] byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [31:0] write_word = (old_image & ~byte_mask) | (wr_data & byte_mask);
  wire [SHADOW_REGS-1:0] write_hit = {{(SHADOW_REGS - 1) {1'b0}}, wr_en && wr_hit} << wr_index;

  // Write the shadow registers
  always @(posedge aclk) begin
    if (!aresetn) begin
      width_reg    <= WIDTH_RESET;
      height_reg   <= HEIGHT_RESET;
      bits_reg     <= BITS_RESET;
      mode_reg     <= MODE_RESET;
      map0_reg     <= MAP0_RESET;
      map1_reg     <= MAP1_RESET;
      black_r_reg  <= {BLACK_W{1'b0}};
      black_gr_reg <= {BLACK_W{1'b0}};
      black_gb_reg <= {BLACK_W{1'b0}};
      black_b_reg  <= {BLACK_W{1'b0}};
      gain_r_reg   <= GAIN_R_RESET;
      gain_g_reg   <= GAIN_G_RESET;
      gain_b_reg   <= GAIN_B_RESET;
    end else begin
      if (write_hit[GEOM_AT]) begin
        width_reg  <= write_word[`DPL_CPD_REG_GEOM_WIDTH_MSB:`DPL_CPD_REG_GEOM_WIDTH_LSB];
        height_reg <= write_word[`DPL_CPD_REG_GEOM_HEIGHT_MSB:`DPL_CPD_REG_GEOM_HEIGHT_LSB];
      end
      if (write_hit[FORMAT_AT]) begin
        bits_reg <= write_word[`DPL_CPD_REG_FORMAT_BITS_MSB:`DPL_CPD_REG_FORMAT_BITS_LSB];
        mode_reg <= write_word[`DPL_CPD_REG_FORMAT_MODE_BIT];
      end
      if (write_hit[MAP0_AT]) begin
        map0_reg <= write_word;
      end
      if (write_hit[MAP1_AT]) begin
        map1_reg <= write_word;
      end
      if (write_hit[BLACK0_AT]) begin
        black_r_reg  <= write_word[`DPL_CPD_REG_BLACK_LO_SHIFT+:BLACK_W];
        black_gr_reg <= write_word[`DPL_CPD_REG_BLACK_HI_SHIFT+:BLACK_W];
      end
      if (write_hit[BLACK1_AT]) begin
        black_gb_reg <= write_word[`DPL_CPD_REG_BLACK_LO_SHIFT+:BLACK_W];
        black_b_reg  <= write_word[`DPL_CPD_REG_BLACK_HI_SHIFT+:BLACK_W];
      end
      if (write_hit[WB0_AT]) begin
        gain_r_reg <= write_word[`DPL_CPD_REG_WB_LO_SHIFT+:GAIN_W];
        gain_g_reg <= write_word[`DPL_CPD_REG_WB_HI_SHIFT+:GAIN_W];
      end
      if (write_hit[WB1_AT]) begin
        gain_b_reg <= write_word[`DPL_CPD_REG_WB_LO_SHIFT+:GAIN_W];
      end
    end
  end

  // Clamp the geometry that a frame takes into the specified range
  reg [X_W-1:0] shadow_width;
  reg [Y_W-1:0] shadow_height;

  always @(*) begin
    shadow_width = {width_reg[X_W-1:2], 2'b00};
    if (shadow_width < WIDTH_MIN) begin
      shadow_width = WIDTH_MIN;
    end else if (shadow_width > WIDTH_MAX) begin
      shadow_width = WIDTH_MAX;
    end

    shadow_height = height_reg;
    if (shadow_height < HEIGHT_MIN) begin
      shadow_height = HEIGHT_MIN;
    end else if (shadow_height > HEIGHT_MAX) begin
      shadow_height = HEIGHT_MAX;
    end
  end

  // Reserved width code 3 acts as 12 bits
  wire [1:0] shadow_bits = (bits_reg == 2'd3) ? `DPL_CPD_REG_FORMAT_BITS_12 : bits_reg;

  // Take the shadow set at a start of frame while a commit is pending. A
  // commit written in the same cycle stays pending for the next frame.
  wire commit_write = wr_en && (wr_addr == `DPL_CPD_REG_COMMIT) && wr_strb[0] &&
      wr_data[`DPL_CPD_REG_COMMIT_GO_BIT];
  wire take = fe_sof_take && pending;

  assign commit_taken = take;
  assign nxt_width    = pending ? shadow_width : act_width;
  assign nxt_height   = pending ? shadow_height : act_height;

  always @(posedge aclk) begin
    if (!aresetn) begin
      pending <= 1'b0;
    end else begin
      pending <= commit_write || (pending && !fe_sof_take);
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      act_width  <= WIDTH_RESET;
      act_height <= HEIGHT_RESET;
      act_bits   <= BITS_RESET;
      act_mode   <= MODE_RESET;
      act_map    <= {MAP1_RESET, MAP0_RESET};
      act_black  <= {`DPL_CPD_BLACKS_W{1'b0}};
      act_gain   <= {GAIN_B_RESET, GAIN_G_RESET, GAIN_R_RESET};
    end else if (take) begin
      act_width  <= shadow_width;
      act_height <= shadow_height;
      act_bits   <= shadow_bits;
      act_mode   <= mode_reg;
      act_map    <= {map1_reg, map0_reg};
      act_black  <= {black_b_reg, black_gb_reg, black_gr_reg, black_r_reg};
      act_gain   <= {gain_b_reg, gain_g_reg, gain_r_reg};
    end
  end

endmodule
