// Tile statistics

`include "dpl_defs.vh"

module dpl_sts (
    input wire aclk,
    input wire aresetn,

    // Active set
    input wire [`DPL_X_W-1:0] act_width,
    input wire [`DPL_Y_W-1:0] act_height,
    input wire                act_half,
    input wire [        15:0] act_sts_thresh,

    // Frame accepted by the front end
    input wire                    frame_start,
    input wire [`DPL_FRAME_W-1:0] frame_number,

    // Pixels from the polarization unit
    input wire                              s_valid,
    input wire                              s_sof,
    input wire                              s_eol,
    input wire                              s_eof,
    input wire [            `DPL_LANES-1:0] s_mask,
    input wire [ `DPL_LANES*`DPL_STK_W-1:0] s_s0,
    input wire [`DPL_LANES*`DPL_DOLP_W-1:0] s_dolp,
    input wire [`DPL_LANES*`DPL_AOLP_W-1:0] s_aolp,
    input wire [            `DPL_LANES-1:0] s_pad,
    input wire [            `DPL_LANES-1:0] s_floor,

    // Frame left the color map
    input wire map_frame_end,

    // Window reads
    input  wire        rd_en,
    input  wire [13:0] rd_addr,
    output wire [31:0] rd_data,
    output wire        rd_valid,

    // Bank release and frame retirement
    input  wire                    release_req,
    output reg                     frame_done,
    output reg                     published,
    output reg  [`DPL_FRAME_W-1:0] pub_frame,
    output reg                     overrun
);

  localparam LANES = `DPL_LANES;
  localparam STK_W = `DPL_STK_W;
  localparam DOLP_W = `DPL_DOLP_W;
  localparam AOLP_W = `DPL_AOLP_W;

  // Tile grid and word layout. The sums hold the largest tile (84 beats of
  // 5,376 / 4 by 512 of 8,192 lines, 172,032 pixels) without overflow.
  localparam ROW_W = 4;
  localparam COL_W = 4;
  localparam TILE_W = ROW_W + COL_W;
  localparam BANK_W = 2;
  localparam BANKS = 1 << BANK_W;
  localparam VALUE_W = 16;
  localparam WEIGHT_W = 8;
  localparam BIN_W = 5;
  localparam SUM_W = 34;
  localparam LOW_W = 32;
  localparam COUNT_W = 18;
  localparam HIST_W = 26;
  localparam ADDR_W = 1 + TILE_W - BANK_W;
  localparam DEPTH = 1 << ADDR_W;
  localparam WORD_W = 2 * SUM_W + COUNT_W + (1 << BIN_W) * HIST_W;

  integer                      lane;
  integer                      index;

  // Gate the lanes that count
  reg     [         LANES-1:0] lane_valid;
  reg     [ LANES*VALUE_W-1:0] lane_s0;
  reg     [ LANES*VALUE_W-1:0] lane_dolp;
  reg     [         LANES-1:0] lane_above;
  reg     [   LANES*BIN_W-1:0] lane_bin;
  reg     [LANES*WEIGHT_W-1:0] lane_weight;
  reg     [         STK_W-1:0] s0_code;
  reg     [        DOLP_W-1:0] dolp_code;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      s0_code = s_s0[lane*STK_W+:STK_W];
      dolp_code = s_dolp[lane*DOLP_W+:DOLP_W];
      lane_valid[lane] = s_mask[lane] && !s_pad[lane] && !s_floor[lane];
      if (!lane_valid[lane] || s0_code[STK_W-1]) begin
        lane_s0[lane*VALUE_W+:VALUE_W] = {VALUE_W{1'b0}};
      end else if (|s0_code[STK_W-2:VALUE_W]) begin
        lane_s0[lane*VALUE_W+:VALUE_W] = {VALUE_W{1'b1}};
      end else begin
        lane_s0[lane*VALUE_W+:VALUE_W] = s0_code[VALUE_W-1:0];
      end
      lane_dolp[lane*VALUE_W+:VALUE_W] = lane_valid[lane] ? dolp_code : {VALUE_W{1'b0}};
      lane_above[lane] = lane_valid[lane] && (dolp_code > act_sts_thresh);
      lane_weight[lane*WEIGHT_W+:WEIGHT_W] = lane_valid[lane] ?
          dolp_code[DOLP_W-1-:WEIGHT_W] : {WEIGHT_W{1'b0}};
      lane_bin[lane*BIN_W+:BIN_W] = s_aolp[lane*AOLP_W+AOLP_W-1-:BIN_W];
    end
  end

  // Tile of each beat
  wire [3:0] tile_col;
  wire [3:0] tile_row;

  dpl_sts_pos u_pos (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_width (act_width),
      .act_height(act_height),
      .act_half  (act_half),
      .s_valid   (s_valid),
      .s_sof     (s_sof),
      .s_eol     (s_eol),
      .tile_col  (tile_col),
      .tile_row  (tile_row)
  );

  // Accumulate
  reg                     acc_bank_reg;
  reg                     pub_bank_reg;
  reg                     publishing_reg;
  reg  [`DPL_FRAME_W-1:0] frame_reg;
  reg  [`DPL_FRAME_W-1:0] accum_frame_reg;
  wire                    acc_rd_en;
  wire [      BANK_W-1:0] acc_rd_sel;
  wire [      ADDR_W-1:0] acc_rd_addr;
  wire [      WORD_W-1:0] acc_rd_data;
  wire                    acc_wr_en;
  wire [      BANK_W-1:0] acc_wr_sel;
  wire [      ADDR_W-1:0] acc_wr_addr;
  wire [      WORD_W-1:0] acc_wr_data;
  wire [      TILE_W-1:0] query_tile;
  wire                    query_touched;
  wire                    acc_frame_end;
  // Only the bound checker reads the busy flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    acc_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  dpl_sts_acc #(
      .ROW_W   (ROW_W),
      .COL_W   (COL_W),
      .BANK_W  (BANK_W),
      .VALUE_W (VALUE_W),
      .WEIGHT_W(WEIGHT_W),
      .BIN_W   (BIN_W),
      .SUM_W   (SUM_W),
      .LOW_W   (LOW_W),
      .COUNT_W (COUNT_W),
      .HIST_W  (HIST_W)
  ) u_acc (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .acc_bank     (acc_bank_reg),
      .s_valid      (s_valid),
      .s_sof        (s_sof),
      .s_eof        (s_eof),
      .s_tile       ({tile_row, tile_col}),
      .s_s0         (lane_s0),
      .s_dolp       (lane_dolp),
      .s_above      (lane_above),
      .s_bin        (lane_bin),
      .s_weight     (lane_weight),
      .mem_rd_en    (acc_rd_en),
      .mem_rd_sel   (acc_rd_sel),
      .mem_rd_addr  (acc_rd_addr),
      .mem_rd_data  (acc_rd_data),
      .mem_wr_en    (acc_wr_en),
      .mem_wr_sel   (acc_wr_sel),
      .mem_wr_addr  (acc_wr_addr),
      .mem_wr_data  (acc_wr_data),
      .query_bank   (pub_bank_reg),
      .query_tile   (query_tile),
      .query_touched(query_touched),
      .frame_end    (acc_frame_end),
      .busy         (acc_busy)
  );

  // Window read-out
  wire [ BANKS-1:0] mem_busy;
  wire              out_rd_en;
  wire [BANK_W-1:0] out_rd_sel;
  wire [ADDR_W-1:0] out_rd_addr;
  wire [WORD_W-1:0] out_rd_data;

  dpl_sts_read #(
      .ROW_W  (ROW_W),
      .COL_W  (COL_W),
      .BANK_W (BANK_W),
      .BIN_W  (BIN_W),
      .SUM_W  (SUM_W),
      .LOW_W  (LOW_W),
      .COUNT_W(COUNT_W),
      .HIST_W (HIST_W)
  ) u_read (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .rd_en        (rd_en),
      .rd_addr      (rd_addr),
      .rd_data      (rd_data),
      .rd_valid     (rd_valid),
      .published    (published),
      .pub_bank     (pub_bank_reg),
      .hold         (publishing_reg),
      .query_tile   (query_tile),
      .query_touched(query_touched),
      .mem_busy     (mem_busy),
      .mem_rd_en    (out_rd_en),
      .mem_rd_sel   (out_rd_sel),
      .mem_rd_addr  (out_rd_addr),
      .mem_rd_data  (out_rd_data)
  );

  // Tile memories, one per pair of tile columns modulo 4, both statistics
  // banks in each. Pairs rather than single columns keep the read apart from
  // the write-back two or three segments behind it also at half resolution,
  // where lines of 8 to 15 beats step the column by one or two and single
  // columns modulo 4 would meet. Pairs are safe only because a segment is
  // written back when the next segment's first beat reaches the add stage.
  // A fixed delay after the segment's last beat would let the next column's
  // read meet it in the same memory. Requests are held off in reset, when the
  // pipeline flops are not yet known.
  wire [BANKS*WORD_W-1:0] mem_data;
  reg  [      BANK_W-1:0] acc_sel_reg;
  reg  [      BANK_W-1:0] out_sel_reg;

  genvar column;
  generate
    for (column = 0; column < BANKS; column = column + 1) begin : g_column
      wire acc_read = acc_rd_en && (acc_rd_sel == column);
      wire acc_write = acc_wr_en && (acc_wr_sel == column);
      wire out_read = out_rd_en && (out_rd_sel == column);
      wire [ADDR_W-1:0] address = acc_write ? acc_wr_addr : (acc_read ? acc_rd_addr : out_rd_addr);

      assign mem_busy[column] = acc_read || acc_write;

      dpl_sram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_mem (
          .clk  (aclk),
          .en   (aresetn && (acc_read || acc_write || out_read)),
          .we   (acc_write),
          .addr (address),
          .wdata(acc_wr_data),
          .rdata(mem_data[column*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Route read data back to whoever asked
  always @(posedge aclk) begin
    if (!aresetn) begin
      acc_sel_reg <= {BANK_W{1'b0}};
      out_sel_reg <= {BANK_W{1'b0}};
    end else begin
      if (acc_rd_en) begin
        acc_sel_reg <= acc_rd_sel;
      end
      if (out_rd_en) begin
        out_sel_reg <= out_rd_sel;
      end
    end
  end

  reg [WORD_W-1:0] acc_word;
  reg [WORD_W-1:0] out_word;

  always @(*) begin
    acc_word = mem_data[0+:WORD_W];
    out_word = mem_data[0+:WORD_W];
    for (index = 1; index < BANKS; index = index + 1) begin
      if (acc_sel_reg == index[BANK_W-1:0]) begin
        acc_word = mem_data[index*WORD_W+:WORD_W];
      end
      if (out_sel_reg == index[BANK_W-1:0]) begin
        out_word = mem_data[index*WORD_W+:WORD_W];
      end
    end
  end

  assign acc_rd_data = acc_word;
  assign out_rd_data = out_word;

  // Publish or discard when the frame's last beat comes in, so that the next
  // frame can follow at once in the other bank. A release in the same cycle
  // comes first. Window reads of a new bank wait until its last segment is
  // written back.
  wire frame_last = s_valid && s_eof;
  wire publish = frame_last && (!published || release_req);

  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_reg       <= {`DPL_FRAME_W{1'b0}};
      accum_frame_reg <= {`DPL_FRAME_W{1'b0}};
      acc_bank_reg    <= 1'b0;
      pub_bank_reg    <= 1'b0;
      publishing_reg  <= 1'b0;
      published       <= 1'b0;
      pub_frame       <= {`DPL_FRAME_W{1'b0}};
      overrun         <= 1'b0;
    end else begin
      if (frame_start) begin
        frame_reg <= frame_number;
      end
      if (s_valid && s_sof) begin
        accum_frame_reg <= frame_reg;
      end
      overrun <= frame_last && published && !release_req;
      if (publish) begin
        published      <= 1'b1;
        pub_bank_reg   <= acc_bank_reg;
        pub_frame      <= s_sof ? frame_reg : accum_frame_reg;
        acc_bank_reg   <= !acc_bank_reg;
        publishing_reg <= 1'b1;
      end else begin
        if (release_req) begin
          published <= 1'b0;
        end
        if (acc_frame_end) begin
          publishing_reg <= 1'b0;
        end
      end
    end
  end

  // Retire a frame once its statistics are settled and the color map is done
  reg  [1:0] sts_ends_reg;
  reg  [1:0] map_ends_reg;
  wire       retire = (sts_ends_reg != 2'd0) && (map_ends_reg != 2'd0);

  always @(posedge aclk) begin
    if (!aresetn) begin
      sts_ends_reg <= 2'd0;
      map_ends_reg <= 2'd0;
      frame_done   <= 1'b0;
    end else begin
      sts_ends_reg <= sts_ends_reg + {1'b0, acc_frame_end} - {1'b0, retire};
      map_ends_reg <= map_ends_reg + {1'b0, map_frame_end} - {1'b0, retire};
      frame_done   <= retire;
    end
  end

endmodule
