// Control and status registers

`include "dpl_defs.vh"
`include "dpl_regs.vh"

module dpl_reg (
    input wire aclk,
    input wire aresetn,

    // AXI4-Lite
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`DPL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    // Protection is not checked, so every access is allowed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`DPL_AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        irq,

    // Active set
    output wire                                cfg_enable,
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

    // List settings of the frame accepted last
    output wire        list_static,
    output wire        list_bank,
    output wire [12:0] list_count,

    // Frame events
    input  wire                    fe_sof_accept,
    input  wire                    fe_frame_start,
    output wire                    frame_start,
    output wire [`DPL_FRAME_W-1:0] frame_number,
    input  wire [             5:0] fe_err,
    input  wire                    fe_idle,
    input  wire                    dma_idle,
    input  wire                    dma_frame_done,
    input  wire [`DPL_FRAME_W-1:0] dma_done_frame,
    input  wire [             1:0] dma_done_slot,
    input  wire                    dma_err,
    input  wire [`DPL_FRAME_W-1:0] dma_err_frame,
    input  wire                    map_frame_end,
    input  wire [            31:0] map_sat_count,
    input  wire [            31:0] map_clamp_count,

    // Table writes
    output wire                       dpc_wr_en,
    output wire                       dpc_wr_bank,
    output wire [               11:0] dpc_wr_addr,
    output wire [  `DPL_DEFECT_W-1:0] dpc_wr_data,
    output wire                       cal_wr_en,
    output wire                       cal_wr_bank,
    output wire [`DPL_KNOT_IDX_W-1:0] cal_wr_knot,
    output wire [    `DPL_KNOT_W-1:0] cal_wr_data,
    output wire                       tone_wr_en,
    output wire                       tone_wr_bank,
    output wire [                7:0] tone_wr_addr,
    output wire [                7:0] tone_wr_data,

    // Statistics read-out and hand-over
    output wire                    sts_rd_en,
    output wire [            13:0] sts_rd_addr,
    input  wire [            31:0] sts_rd_data,
    input  wire                    sts_rd_valid,
    output wire                    sts_release,
    input  wire                    sts_frame_done,
    input  wire                    sts_published,
    input  wire [`DPL_FRAME_W-1:0] sts_pub_frame,
    input  wire                    sts_overrun
);

  localparam AW = `DPL_AXIL_ADDR_W;
  localparam FRAME_W = `DPL_FRAME_W;
  localparam IRQ_W = 4;
  localparam [IRQ_W-1:0] IRQ_GEOM = {{(IRQ_W - 1) {1'b0}}, 1'b1} << `DPL_REG_IRQ_GEOM_ERR_BIT;
  localparam GEOM_CODES = 6;
  localparam [31:0] STS_BASE = `DPL_REG_STS_WIN;
  localparam STS_SPAN_W = $clog2(256 * `DPL_TILES);
  localparam STS_WORD_SPAN_W = `DPL_STS_WORD_IDX_W + 2;

  // Register access
  wire                  wr_en;
  wire [        AW-1:0] wr_addr;
  wire [          31:0] wr_data;
  wire [           3:0] wr_strb;
  wire                  wr_defer;
  wire                  wr_done;
  wire                  wr_reject;
  wire [           2:0] table_bank;
  wire [           2:0] table_busy;
  wire                  rd_en;
  wire [        AW-1:0] rd_addr;
  reg                   rd_done_reg;
  reg  [          31:0] rd_data_reg;
  wire [          31:0] cfg_rd_data;

  wire [          31:0] wr_offset = {{(32 - AW) {1'b0}}, wr_addr};
  wire [          31:0] rd_offset = {{(32 - AW) {1'b0}}, rd_addr};

  // Status and control state
  reg                   enable_reg;
  reg                   idle_reg;
  reg                   overrun_reg;
  reg  [           1:0] done_slot_reg;
  reg  [   FRAME_W-1:0] done_frame_reg;
  reg  [     IRQ_W-1:0] irq_status_reg;
  reg  [     IRQ_W-1:0] irq_enable_reg;
  reg                   irq_reg;
  reg  [  GEOM_CODES:1] err_geom_reg;
  reg                   err_empty_reg;
  reg                   err_dma_reg;
  reg                   err_table_reg;
  reg  [`DPL_ERR_W-1:0] err_first_code_reg;
  reg  [   FRAME_W-1:0] err_first_frame_reg;
  reg  [   FRAME_W-1:0] dma_err_frame_reg;
  reg  [   FRAME_W-1:0] frame_number_reg;
  reg  [          31:0] frame_count_reg;
  reg  [          31:0] sat_count_reg;
  reg  [          31:0] clamp_count_reg;
  reg                   frame_start_reg;
  reg                   release_reg;
  reg                   sts_wait_reg;

  wire                  snap_cal_bank;
  wire                  snap_tone_bank;
  wire                  shadow_dpc_bank;
  wire                  shadow_cal_bank;
  wire                  shadow_tone_bank;
  wire                  pending;
  wire                  commit_taken;
  wire                  frame_done;
  wire [   FRAME_W-1:0] frame_done_number;
  wire [           1:0] frame_done_slot;

  // AXI4-Lite port
  dpl_reg_axil u_axil (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_defer      (wr_defer),
      .wr_done       (wr_done),
      .wr_reject     (wr_reject),
      .rd_en         (rd_en),
      .rd_addr       (rd_addr),
      .rd_done       (rd_done_reg),
      .rd_data       (rd_data_reg)
  );

  // Configuration sets
  dpl_reg_cfg u_cfg (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .wr_en            (wr_en),
      .wr_offset        (wr_offset),
      .wr_data          (wr_data),
      .wr_strb          (wr_strb),
      .rd_offset        (rd_offset),
      .rd_data          (cfg_rd_data),
      .fe_sof_accept    (fe_sof_accept),
      .fe_frame_start   (fe_frame_start),
      .pending          (pending),
      .commit_taken     (commit_taken),
      .act_width        (act_width),
      .act_height       (act_height),
      .act_x0           (act_x0),
      .act_y0           (act_y0),
      .act_bits         (act_bits),
      .act_layout       (act_layout),
      .act_dms          (act_dms),
      .act_half         (act_half),
      .act_black        (act_black),
      .act_cal_knots_x  (act_cal_knots_x),
      .act_cal_knots_y  (act_cal_knots_y),
      .act_cal_spacing  (act_cal_spacing),
      .act_cal_bank     (act_cal_bank),
      .act_cal_bypass   (act_cal_bypass),
      .act_pol_floor    (act_pol_floor),
      .act_dms_ratio    (act_dms_ratio),
      .act_dpc_static   (act_dpc_static),
      .act_dpc_dynamic  (act_dpc_dynamic),
      .act_dpc_bank     (act_dpc_bank),
      .act_dpc_count    (act_dpc_count),
      .act_dpc_hot      (act_dpc_hot),
      .act_dpc_cold     (act_dpc_cold),
      .act_map_gain     (act_map_gain),
      .act_map_shift    (act_map_shift),
      .act_map_tone_bank(act_map_tone_bank),
      .act_sts_thresh   (act_sts_thresh),
      .act_burst_age    (act_burst_age),
      .act_plane_fmt    (act_plane_fmt),
      .act_plane_base   (act_plane_base),
      .act_plane_stride (act_plane_stride),
      .act_plane_pitch  (act_plane_pitch),
      .nxt_width        (nxt_width),
      .nxt_height       (nxt_height),
      .nxt_x0           (nxt_x0),
      .nxt_y0           (nxt_y0),
      .list_static      (list_static),
      .list_bank        (list_bank),
      .list_count       (list_count),
      .snap_cal_bank    (snap_cal_bank),
      .snap_tone_bank   (snap_tone_bank),
      .shadow_dpc_bank  (shadow_dpc_bank),
      .shadow_cal_bank  (shadow_cal_bank),
      .shadow_tone_bank (shadow_tone_bank)
  );

  // Table windows
  dpl_reg_table u_table (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .wr_en           (wr_en),
      .wr_offset       (wr_offset),
      .wr_data         (wr_data),
      .wr_defer        (wr_defer),
      .wr_done         (wr_done),
      .wr_reject       (wr_reject),
      .table_bank      (table_bank),
      .table_busy      (table_busy),
      .fe_sof_accept   (fe_sof_accept),
      .sts_frame_done  (sts_frame_done),
      .list_bank       (list_bank),
      .snap_cal_bank   (snap_cal_bank),
      .snap_tone_bank  (snap_tone_bank),
      .pending         (pending),
      .shadow_dpc_bank (shadow_dpc_bank),
      .shadow_cal_bank (shadow_cal_bank),
      .shadow_tone_bank(shadow_tone_bank),
      .dpc_wr_en       (dpc_wr_en),
      .dpc_wr_bank     (dpc_wr_bank),
      .dpc_wr_addr     (dpc_wr_addr),
      .dpc_wr_data     (dpc_wr_data),
      .cal_wr_en       (cal_wr_en),
      .cal_wr_bank     (cal_wr_bank),
      .cal_wr_knot     (cal_wr_knot),
      .cal_wr_data     (cal_wr_data),
      .tone_wr_en      (tone_wr_en),
      .tone_wr_bank    (tone_wr_bank),
      .tone_wr_addr    (tone_wr_addr),
      .tone_wr_data    (tone_wr_data)
  );

  // Frame completion
  dpl_reg_done u_done (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .dma_frame_done(dma_frame_done),
      .dma_done_frame(dma_done_frame),
      .dma_done_slot (dma_done_slot),
      .sts_frame_done(sts_frame_done),
      .done          (frame_done),
      .done_frame    (frame_done_number),
      .done_slot     (frame_done_slot)
  );

  // Decode the writes to this block's own registers
  wire ctrl_write = wr_en && (wr_offset == `DPL_REG_CTRL);
  wire irq_enable_write = wr_en && (wr_offset == `DPL_REG_IRQ_ENABLE);
  wire status_write = wr_en && (wr_offset == `DPL_REG_STATUS) && wr_strb[0];
  wire overrun_clear = status_write && wr_data[`DPL_REG_STATUS_STS_OVERRUN_BIT];
  wire irq_write = wr_en && (wr_offset == `DPL_REG_IRQ_STATUS) && wr_strb[0];
  wire [IRQ_W-1:0] irq_clear = irq_write ? wr_data[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire err_write = wr_en && (wr_offset == `DPL_REG_ERR);
  wire [GEOM_CODES:1] err_geom_clear =
      (err_write && wr_strb[0]) ? wr_data[GEOM_CODES:1] : {GEOM_CODES{1'b0}};
  wire err_dma_clear = err_write && wr_strb[`DPL_REG_ERR_DMA_RESP_BIT / 8] &&
      wr_data[`DPL_REG_ERR_DMA_RESP_BIT];
  wire err_table_clear = err_write && wr_strb[`DPL_REG_ERR_TABLE_BUSY_BIT / 8] &&
      wr_data[`DPL_REG_ERR_TABLE_BUSY_BIT];
  wire release_write = wr_en && (wr_offset == `DPL_REG_STS_RELEASE) && wr_strb[0] && wr_data[0];

  // Control
  always @(posedge aclk) begin
    if (!aresetn) begin
      enable_reg     <= 1'b0;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      if (ctrl_write && wr_strb[0]) begin
        enable_reg <= wr_data[`DPL_REG_CTRL_ENABLE_BIT];
      end
      if (irq_enable_write && wr_strb[0]) begin
        irq_enable_reg <= wr_data[IRQ_W-1:0];
      end
    end
  end

  assign cfg_enable = enable_reg;

  // Frame numbers and counters
  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_number_reg <= {FRAME_W{1'b0}};
      frame_count_reg  <= 32'd0;
      frame_start_reg  <= 1'b0;
      sat_count_reg    <= 32'd0;
      clamp_count_reg  <= 32'd0;
    end else begin
      if (fe_sof_accept) begin
        frame_number_reg <= frame_number_reg + 1'b1;
        frame_count_reg  <= frame_count_reg + 1'b1;
      end
      frame_start_reg <= fe_frame_start;
      if (map_frame_end) begin
        sat_count_reg   <= map_sat_count;
        clamp_count_reg <= map_clamp_count;
      end
    end
  end

  assign frame_start  = frame_start_reg;
  assign frame_number = frame_number_reg;

  // Status
  always @(posedge aclk) begin
    if (!aresetn) begin
      idle_reg       <= 1'b1;
      overrun_reg    <= 1'b0;
      done_slot_reg  <= 2'd0;
      done_frame_reg <= {FRAME_W{1'b0}};
    end else begin
      idle_reg    <= fe_idle && dma_idle;
      overrun_reg <= (overrun_reg && !overrun_clear) || sts_overrun;
      if (frame_done) begin
        done_slot_reg  <= frame_done_slot;
        done_frame_reg <= frame_done_number;
      end
    end
  end

  // Delay the clears of the geometry bits in ERR and IRQ_STATUS by one cycle.
  // The front end registers each code, so it arrives here one cycle after the
  // beat that records it, and the delayed clear meets it in the order of that
  // beat's cycle. Reads and irq see these bits with the late update applied.
  reg [GEOM_CODES:1] err_geom_clear_reg;
  reg                geom_irq_clear_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      err_geom_clear_reg <= {GEOM_CODES{1'b0}};
      geom_irq_clear_reg <= 1'b0;
    end else begin
      err_geom_clear_reg <= err_geom_clear;
      geom_irq_clear_reg <= irq_clear[`DPL_REG_IRQ_GEOM_ERR_BIT];
    end
  end

  // Interrupts
  reg [IRQ_W-1:0] irq_set;

  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`DPL_REG_IRQ_FRAME_DONE_BIT] = frame_done;
    irq_set[`DPL_REG_IRQ_GEOM_ERR_BIT] = |fe_err;
    irq_set[`DPL_REG_IRQ_DMA_ERR_BIT] = dma_err;
    irq_set[`DPL_REG_IRQ_COMMIT_TAKEN_BIT] = commit_taken;
  end

  wire [IRQ_W-1:0] irq_status_now =
      (irq_status_reg & ~(geom_irq_clear_reg ? IRQ_GEOM : {IRQ_W{1'b0}})) | (irq_set & IRQ_GEOM);

  always @(posedge aclk) begin
    if (!aresetn) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_now & ~(irq_clear & ~IRQ_GEOM)) | (irq_set & ~IRQ_GEOM);
      irq_reg        <= |(irq_status_now & irq_enable_reg);
    end
  end

  assign irq = aresetn && irq_reg;

  // Errors. A geometry code becomes the first error when ERR was empty after
  // the clear of its beat's cycle, the one before. The frame number then
  // already counts a frame that the beat started, so it names the frame open
  // at the beat. A response error or a rejected table write is decided in its
  // own cycle, and it overrides a geometry code arriving in that cycle, which
  // belongs to the cycle before. A rejected table write names the frame
  // accepted last.
  wire [GEOM_CODES:1] err_geom_now = (err_geom_reg & ~err_geom_clear_reg) | fe_err;
  wire [GEOM_CODES:1] err_geom_left = err_geom_now & ~err_geom_clear;
  wire err_dma_left = err_dma_reg && !err_dma_clear;
  wire err_table_left = err_table_reg && !err_table_clear;
  wire err_left = (|err_geom_left) || err_dma_left || err_table_left;
  wire geom_first = (|fe_err) && err_empty_reg;
  wire other_first = (dma_err || wr_reject) && !err_left;
  wire [`DPL_ERR_W-1:0] other_code = dma_err ? `DPL_ERR_DMA_RESP : `DPL_ERR_TABLE_BUSY;
  wire [FRAME_W-1:0] other_frame = dma_err ? dma_err_frame : frame_number_reg;
  reg [`DPL_ERR_W-1:0] geom_lowest;
  integer code;

  always @(*) begin
    geom_lowest = {`DPL_ERR_W{1'b0}};
    for (code = GEOM_CODES; code >= 1; code = code - 1) begin
      if (fe_err[code-1]) begin
        geom_lowest = code[`DPL_ERR_W-1:0];
      end
    end
  end

  wire [`DPL_ERR_W-1:0] err_first_code_now = geom_first ? geom_lowest : err_first_code_reg;
  wire [FRAME_W-1:0] err_first_frame_now = geom_first ? frame_number_reg : err_first_frame_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      err_geom_reg        <= {GEOM_CODES{1'b0}};
      err_dma_reg         <= 1'b0;
      err_table_reg       <= 1'b0;
      err_empty_reg       <= 1'b1;
      err_first_code_reg  <= {`DPL_ERR_W{1'b0}};
      err_first_frame_reg <= {FRAME_W{1'b0}};
      dma_err_frame_reg   <= {FRAME_W{1'b0}};
    end else begin
      err_geom_reg  <= err_geom_now;
      err_dma_reg   <= err_dma_left || dma_err;
      err_table_reg <= err_table_left || wr_reject;
      err_empty_reg <= !err_left;
      if (other_first) begin
        err_first_code_reg  <= other_code;
        err_first_frame_reg <= other_frame;
      end else begin
        err_first_code_reg  <= err_first_code_now;
        err_first_frame_reg <= err_first_frame_now;
      end
      if (dma_err) begin
        dma_err_frame_reg <= dma_err_frame;
      end
    end
  end

  // Statistics release
  always @(posedge aclk) begin
    if (!aresetn) begin
      release_reg <= 1'b0;
    end else begin
      release_reg <= release_write;
    end
  end

  assign sts_release = release_reg;

  // Read the registers of this block
  reg [31:0] local_rd_data;

  always @(*) begin
    local_rd_data = 32'd0;
    case (rd_offset)
      `DPL_REG_ID: local_rd_data = `DPL_REG_ID_VALUE;
      `DPL_REG_VERSION: local_rd_data = `DPL_REG_VERSION_VALUE;
      `DPL_REG_CTRL: local_rd_data[`DPL_REG_CTRL_ENABLE_BIT] = enable_reg;
      `DPL_REG_STATUS: begin
        local_rd_data[`DPL_REG_STATUS_IDLE_BIT] = idle_reg;
        local_rd_data[`DPL_REG_STATUS_PENDING_BIT] = pending;
        local_rd_data[`DPL_REG_STATUS_STS_OVERRUN_BIT] = overrun_reg;
        local_rd_data[`DPL_REG_STATUS_SLOT_MSB:`DPL_REG_STATUS_SLOT_LSB] = done_slot_reg;
        local_rd_data[`DPL_REG_STATUS_CAL_BUSY_BIT] = table_busy[1];
        local_rd_data[`DPL_REG_STATUS_DEFECT_BUSY_BIT] = table_busy[0];
        local_rd_data[`DPL_REG_STATUS_TONE_BUSY_BIT] = table_busy[2];
        local_rd_data[`DPL_REG_STATUS_CAL_WR_BANK_BIT] = table_bank[1];
        local_rd_data[`DPL_REG_STATUS_DEFECT_WR_BANK_BIT] = table_bank[0];
        local_rd_data[`DPL_REG_STATUS_TONE_WR_BANK_BIT] = table_bank[2];
        local_rd_data[`DPL_REG_STATUS_FRAME_MSB:`DPL_REG_STATUS_FRAME_LSB] = done_frame_reg;
      end
      `DPL_REG_IRQ_STATUS: local_rd_data[IRQ_W-1:0] = irq_status_now;
      `DPL_REG_IRQ_ENABLE: local_rd_data[IRQ_W-1:0] = irq_enable_reg;
      `DPL_REG_ERR: begin
        local_rd_data[GEOM_CODES:1] = err_geom_now;
        local_rd_data[`DPL_REG_ERR_DMA_RESP_BIT] = err_dma_reg;
        local_rd_data[`DPL_REG_ERR_TABLE_BUSY_BIT] = err_table_reg;
      end
      `DPL_REG_ERR_FIRST: begin
        local_rd_data[`DPL_REG_ERR_FIRST_CODE_MSB:`DPL_REG_ERR_FIRST_CODE_LSB] = err_first_code_now;
        local_rd_data[`DPL_REG_ERR_FIRST_FRAME_SHIFT+:FRAME_W] = err_first_frame_now;
      end
      `DPL_REG_DMA_ERR_FRAME: local_rd_data[FRAME_W-1:0] = dma_err_frame_reg;
      `DPL_REG_FRAME_COUNT: local_rd_data = frame_count_reg;
      `DPL_REG_SAT_COUNT: local_rd_data = sat_count_reg;
      `DPL_REG_CLAMP_COUNT: local_rd_data = clamp_count_reg;
      `DPL_REG_STS_INFO: begin
        local_rd_data[`DPL_REG_STS_INFO_FRAME_MSB:`DPL_REG_STS_INFO_FRAME_LSB] = sts_pub_frame;
        local_rd_data[`DPL_REG_STS_INFO_PUBLISHED_BIT] = sts_published;
      end
      default: local_rd_data = 32'd0;
    endcase
  end

  // Answer a register read two cycles later, or a statistics read once the
  // bank returns the word. The register halves of the map are muxed apart and
  // merged in the second cycle to keep the decode inside one clock.
  reg read_split_reg;
  reg [31:0] read_local_reg;
  reg [31:0] read_cfg_reg;

  wire sts_window = (rd_offset[31:STS_SPAN_W] == STS_BASE[31:STS_SPAN_W]);
  wire sts_hit = sts_window && (rd_offset[1:0] == 2'b00);
  wire sts_answer = (sts_rd_en || sts_wait_reg) && sts_rd_valid;

  assign sts_rd_en   = rd_en && sts_hit;
  assign sts_rd_addr = {rd_offset[STS_SPAN_W-1:STS_WORD_SPAN_W], rd_offset[STS_WORD_SPAN_W-1:2]};

  always @(posedge aclk) begin
    if (!aresetn) begin
      read_split_reg <= 1'b0;
      sts_wait_reg   <= 1'b0;
      rd_done_reg    <= 1'b0;
    end else begin
      read_split_reg <= rd_en && !sts_hit;
      sts_wait_reg   <= (sts_rd_en || sts_wait_reg) && !sts_rd_valid;
      rd_done_reg    <= read_split_reg || sts_answer;
    end
  end

  always @(posedge aclk) begin
    if (rd_en) begin
      read_local_reg <= local_rd_data;
      read_cfg_reg   <= cfg_rd_data;
    end
  end

  always @(posedge aclk) begin
    if (read_split_reg) begin
      rd_data_reg <= read_local_reg | read_cfg_reg;
    end else if (sts_answer) begin
      rd_data_reg <= sts_rd_data;
    end
  end

endmodule
