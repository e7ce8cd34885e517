// HDR control and status registers

`include "dpl_hdr_defs.vh"
`include "dpl_hdr_regs.vh"

module dpl_hdr_reg (
    input wire aclk,
    input wire aresetn,

    // AXI4-Lite
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [`DPL_HDR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    // Protection is not checked, so every access is allowed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    output wire [                     1:0] s_axil_bresp,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    input  wire [`DPL_HDR_AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output reg                             irq,

    // Settings
    output reg                           cfg_enable,
    output wire [      `DPL_HDR_X_W-1:0] nxt_width,
    output wire [      `DPL_HDR_Y_W-1:0] nxt_height,
    output wire [                   2:0] nxt_expo_count,
    output wire                          nxt_expo_counted,
    output wire [                   1:0] nxt_expo_first,
    output wire                          nxt_sync,
    output wire                          nxt_restart,
    output wire [                   1:0] nxt_ring,
    output wire [      `DPL_HDR_X_W-1:0] act_width,
    output wire [      `DPL_HDR_Y_W-1:0] act_height,
    output wire [                   1:0] act_bits,
    output wire                          act_phase_x,
    output wire                          act_phase_y,
    output wire [    `DPL_HDR_PIX_W-1:0] act_clip,
    output wire [ `DPL_HDR_BLACKS_W-1:0] act_black,
    output wire [   `DPL_HDR_CONF_W-1:0] act_cmax,
    output wire [  `DPL_HDR_GAINS_W-1:0] act_gain,
    output wire [`DPL_HDR_WEIGHTS_W-1:0] act_weight,
    output wire [ `DPL_HDR_NOISES_W-1:0] act_noise,
    output wire [   `DPL_HDR_ADDR_W-1:0] act_base,
    output wire [  `DPL_HDR_PITCH_W-1:0] act_pitch,
    output wire [ `DPL_HDR_STRIDE_W-1:0] act_stride,
    output wire [  `DPL_HDR_SHIFT_W-1:0] act_out_shift,
    output wire                          act_out_wide,
    output wire                          act_out_enable,

    // Frame events
    input  wire                      fe_sof_take,
    input  wire [`DPL_HDR_ERR_W-1:0] fe_err,
    input  wire                      fe_tag_err,
    input  wire                      fe_idle,
    input  wire [               1:0] frame_expo,
    input  wire [               1:0] frame_wr_buf,
    input  wire                      rd_error,
    input  wire                      wr_error,
    input  wire                      wr_frame_done,
    input  wire                      out_frame_written,
    input  wire                      out_frame_taken,
    output reg                       frame_written
);

  localparam AW = `DPL_HDR_AXIL_ADDR_W;
  localparam COUNT_W = 16;
  localparam IRQ_W = `DPL_HDR_REG_IRQ_ALL_MSB + 1;
  localparam GEOM_ERR_W = `DPL_HDR_ERR_W;
  localparam ERR_W = `DPL_HDR_REG_ERR_ALL_MSB - `DPL_HDR_REG_ERR_ALL_LSB + 1;
  localparam CODE_W = `DPL_HDR_REG_ERR_FIRST_CODE_MSB + 1;
  localparam STROBED_W = `DPL_HDR_REG_ERR_ALL_MSB + 1;

  // Keep the write buffer of up to 16 frames that wait for FRAME_DONE. The
  // barrier stays closed while the queue is full, which only a stalled
  // output followed by many frames with the output off can reach.
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_W = 4;
  localparam WAIT_W = QUEUE_W + 1;
  localparam [WAIT_W-1:0] WAIT_LIMIT = QUEUE_DEPTH;

  // Register access
  wire          wr_en;
  wire [AW-1:0] wr_addr;
  wire [  31:0] wr_data;
  wire [   3:0] wr_strb;
  wire [AW-1:0] rd_addr;
  reg  [  31:0] rd_data;

  dpl_axil_port #(
      .ADDR_W(AW),
      .DATA_W(32)
  ) u_axil (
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
      .rd_addr       (rd_addr),
      .rd_data       (rd_data)
  );

  // Shadow and active sets
  reg         ctrl_out_enable_reg;
  wire        pending;
  wire        commit_taken;
  wire [31:0] set_rd_data;

  dpl_hdr_reg_set u_set (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .wr_en           (wr_en),
      .wr_addr         (wr_addr),
      .wr_data         (wr_data),
      .wr_strb         (wr_strb),
      .rd_addr         (rd_addr),
      .rd_data         (set_rd_data),
      .fe_sof_take     (fe_sof_take),
      .ctrl_out_enable (ctrl_out_enable_reg),
      .pending         (pending),
      .commit_taken    (commit_taken),
      .nxt_width       (nxt_width),
      .nxt_height      (nxt_height),
      .nxt_expo_count  (nxt_expo_count),
      .nxt_expo_counted(nxt_expo_counted),
      .nxt_expo_first  (nxt_expo_first),
      .nxt_sync        (nxt_sync),
      .nxt_restart     (nxt_restart),
      .nxt_ring        (nxt_ring),
      .act_width       (act_width),
      .act_height      (act_height),
      .act_bits        (act_bits),
      .act_phase_x     (act_phase_x),
      .act_phase_y     (act_phase_y),
      .act_clip        (act_clip),
      .act_black       (act_black),
      .act_cmax        (act_cmax),
      .act_gain        (act_gain),
      .act_weight      (act_weight),
      .act_noise       (act_noise),
      .act_base        (act_base),
      .act_pitch       (act_pitch),
      .act_stride      (act_stride),
      .act_out_shift   (act_out_shift),
      .act_out_wide    (act_out_wide),
      .act_out_enable  (act_out_enable)
  );

  // Control and status state
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [ERR_W-1:0] err_reg;
  reg [CODE_W-1:0] err_first_code_reg;
  reg [COUNT_W-1:0] err_first_frame_reg;
  reg [COUNT_W-1:0] frame_count_reg;
  reg [COUNT_W-1:0] frames_done_reg;
  reg [1:0] buffer_reg;
  reg buffer_valid_reg;

  // Decode the writes to the control registers under their byte strobes
  wire [STROBED_W-1:0] byte_mask = {{(STROBED_W - 8) {wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [STROBED_W-1:0] strobed_data = wr_data[STROBED_W-1:0] & byte_mask;
  wire ctrl_write = wr_en && wr_strb[0] && (wr_addr == `DPL_HDR_REG_CTRL);
  wire irq_enable_write = wr_en && wr_strb[0] && (wr_addr == `DPL_HDR_REG_IRQ_ENABLE);
  wire irq_status_write = wr_en && (wr_addr == `DPL_HDR_REG_IRQ_STATUS);
  wire err_write = wr_en && (wr_addr == `DPL_HDR_REG_ERR);

  wire [IRQ_W-1:0] irq_clear = irq_status_write ? strobed_data[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [ERR_W-1:0] err_clear =
      err_write ? strobed_data[`DPL_HDR_REG_ERR_ALL_MSB:`DPL_HDR_REG_ERR_ALL_LSB] : {ERR_W{1'b0}};

  // Control
  always @(posedge aclk) begin
    if (!aresetn) begin
      cfg_enable          <= 1'b0;
      ctrl_out_enable_reg <= 1'b1;
      irq_enable_reg      <= {IRQ_W{1'b0}};
    end else begin
      if (ctrl_write) begin
        cfg_enable          <= wr_data[`DPL_HDR_REG_CTRL_ENABLE_BIT];
        ctrl_out_enable_reg <= wr_data[`DPL_HDR_REG_CTRL_OUT_ENABLE_BIT];
      end
      if (irq_enable_write) begin
        irq_enable_reg <= wr_data[IRQ_W-1:0];
      end
    end
  end

  // Count the frames handled
  reg started_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_count_reg <= {COUNT_W{1'b0}};
      started_reg     <= 1'b0;
    end else begin
      if (fe_sof_take) begin
        frame_count_reg <= frame_count_reg + 1'b1;
      end
      started_reg <= fe_sof_take;
    end
  end

  // A frame is done once it has both its last write response and its last
  // output beat. Both events come in frame order, so each source only counts
  // how many frames it is ahead of the frames done.
  reg  [WAIT_W-1:0] wr_ahead_reg;
  reg  [WAIT_W-1:0] taken_ahead_reg;
  reg  [WAIT_W-1:0] waiting_reg;

  wire              wr_ready = (wr_ahead_reg != {WAIT_W{1'b0}}) || wr_frame_done;
  wire              taken_ready = (taken_ahead_reg != {WAIT_W{1'b0}}) || out_frame_taken;
  wire              frame_done = wr_ready && taken_ready;

  wire [WAIT_W-1:0] wr_step = {{(WAIT_W - 1) {1'b0}}, wr_frame_done};
  wire [WAIT_W-1:0] taken_step = {{(WAIT_W - 1) {1'b0}}, out_frame_taken};
  wire [WAIT_W-1:0] start_step = {{(WAIT_W - 1) {1'b0}}, fe_sof_take};
  wire [WAIT_W-1:0] done_step = {{(WAIT_W - 1) {1'b0}}, frame_done};

  always @(posedge aclk) begin
    if (!aresetn) begin
      wr_ahead_reg    <= {WAIT_W{1'b0}};
      taken_ahead_reg <= {WAIT_W{1'b0}};
      waiting_reg     <= {WAIT_W{1'b0}};
      frames_done_reg <= {COUNT_W{1'b0}};
    end else begin
      wr_ahead_reg    <= wr_ahead_reg + wr_step - done_step;
      taken_ahead_reg <= taken_ahead_reg + taken_step - done_step;
      waiting_reg     <= waiting_reg + start_step - done_step;
      if (frame_done) begin
        frames_done_reg <= frames_done_reg + 1'b1;
      end
    end
  end

  // Queue the write buffers, indexed by frame number
  reg [1:0] queue_reg[0:QUEUE_DEPTH-1];
  wire [QUEUE_W-1:0] push_index = frame_count_reg[QUEUE_W-1:0] - 1'b1;
  wire [QUEUE_W-1:0] done_index = frames_done_reg[QUEUE_W-1:0];

  always @(posedge aclk) begin
    if (started_reg) begin
      queue_reg[push_index] <= frame_wr_buf;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      buffer_reg       <= 2'd0;
      buffer_valid_reg <= 1'b0;
    end else if (frame_done) begin
      buffer_reg       <= queue_reg[done_index];
      buffer_valid_reg <= 1'b1;
    end
  end

  // Open the barrier once the current frame is in memory and in the output
  // FIFO, and a queue entry is free for the next frame
  reg  wr_seen_reg;
  reg  out_seen_reg;

  wire wr_seen = wr_seen_reg || wr_frame_done;
  wire out_seen = out_seen_reg || out_frame_written;
  wire queue_room = (waiting_reg < WAIT_LIMIT);
  wire barrier_open = wr_seen && out_seen && queue_room;

  always @(posedge aclk) begin
    if (!aresetn) begin
      wr_seen_reg   <= 1'b0;
      out_seen_reg  <= 1'b0;
      frame_written <= 1'b0;
    end else begin
      wr_seen_reg   <= wr_seen && !barrier_open;
      out_seen_reg  <= out_seen && !barrier_open;
      frame_written <= barrier_open;
    end
  end

  // Interrupts. The error reports show in IRQ_STATUS in their own cycle, as
  // in ERR below.
  reg [IRQ_W-1:0] irq_set;
  reg [IRQ_W-1:0] irq_reported;

  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`DPL_HDR_REG_IRQ_FRAME_DONE_BIT] = frame_done;
    irq_set[`DPL_HDR_REG_IRQ_COMMIT_TAKEN_BIT] = commit_taken;
    irq_reported = {IRQ_W{1'b0}};
    irq_reported[`DPL_HDR_REG_IRQ_GEOM_ERR_BIT] = |fe_err;
    irq_reported[`DPL_HDR_REG_IRQ_MEM_ERR_BIT] = rd_error || wr_error;
    irq_reported[`DPL_HDR_REG_IRQ_TAG_ERR_BIT] = fe_tag_err;
  end

  wire [IRQ_W-1:0] irq_status_value = irq_status_reg | irq_reported;

  always @(posedge aclk) begin
    if (!aresetn) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq            <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_value & ~irq_clear) | irq_set;
      irq            <= |(irq_status_value & irq_enable_reg);
    end
  end

  // Errors, bit n - 1 for code n. Each error input is a registered report,
  // high in the cycle after the cycle that records its code, so its bit shows
  // at once and a W1C write in the report cycle clears it.
  wire [ERR_W-1:0] err_reported;

  assign err_reported[GEOM_ERR_W-1:0] = fe_err;
  assign err_reported[`DPL_HDR_REG_ERR_CODE_READ_RESP-1] = rd_error;
  assign err_reported[`DPL_HDR_REG_ERR_CODE_WRITE_RESP-1] = wr_error;
  assign err_reported[`DPL_HDR_REG_ERR_CODE_BAD_TAG-1] = fe_tag_err;

  reg [CODE_W-1:0] err_lowest;
  integer code;

  always @(*) begin
    err_lowest = {CODE_W{1'b0}};
    for (code = ERR_W; code >= 1; code = code - 1) begin
      if (err_reported[code-1]) begin
        err_lowest = code[CODE_W-1:0];
      end
    end
  end

  // Keep the lowest reported code as the first when ERR was zero after the
  // clears of the recording cycle, which err_reg now holds. The frame count
  // already includes a frame handled in that cycle.
  wire [ERR_W-1:0] err_value = err_reg | err_reported;
  wire err_first_new = (|err_reported) && !(|err_reg);
  wire [CODE_W-1:0] err_first_code_value = err_first_new ? err_lowest : err_first_code_reg;
  wire [COUNT_W-1:0] err_first_frame_value =
      err_first_new ? frame_count_reg - 1'b1 : err_first_frame_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      err_reg             <= {ERR_W{1'b0}};
      err_first_code_reg  <= {CODE_W{1'b0}};
      err_first_frame_reg <= {COUNT_W{1'b0}};
    end else begin
      err_reg             <= err_value & ~err_clear;
      err_first_code_reg  <= err_first_code_value;
      err_first_frame_reg <= err_first_frame_value;
    end
  end

  // Read the registers
  wire idle = fe_idle && (waiting_reg == {WAIT_W{1'b0}});

  always @(*) begin
    rd_data = set_rd_data;
    case (rd_addr)
      `DPL_HDR_REG_ID: rd_data = `DPL_HDR_REG_ID_VALUE;
      `DPL_HDR_REG_VERSION: rd_data = `DPL_HDR_REG_VERSION_VALUE;
      `DPL_HDR_REG_CTRL: begin
        rd_data[`DPL_HDR_REG_CTRL_ENABLE_BIT] = cfg_enable;
        rd_data[`DPL_HDR_REG_CTRL_OUT_ENABLE_BIT] = ctrl_out_enable_reg;
      end
      `DPL_HDR_REG_STATUS: begin
        rd_data[`DPL_HDR_REG_STATUS_IDLE_BIT] = idle;
        rd_data[`DPL_HDR_REG_STATUS_PENDING_BIT] = pending;
        rd_data[`DPL_HDR_REG_STATUS_EXPO_MSB:`DPL_HDR_REG_STATUS_EXPO_LSB] = frame_expo;
        rd_data[`DPL_HDR_REG_STATUS_BUFFER_MSB:`DPL_HDR_REG_STATUS_BUFFER_LSB] = buffer_reg;
        rd_data[`DPL_HDR_REG_STATUS_BUFFER_VALID_BIT] = buffer_valid_reg;
        rd_data[`DPL_HDR_REG_STATUS_FRAME_MSB:`DPL_HDR_REG_STATUS_FRAME_LSB] = frames_done_reg;
      end
      `DPL_HDR_REG_IRQ_STATUS: rd_data[IRQ_W-1:0] = irq_status_value;
      `DPL_HDR_REG_IRQ_ENABLE: rd_data[IRQ_W-1:0] = irq_enable_reg;
      `DPL_HDR_REG_ERR: rd_data[`DPL_HDR_REG_ERR_ALL_MSB:`DPL_HDR_REG_ERR_ALL_LSB] = err_value;
      `DPL_HDR_REG_ERR_FIRST: begin
        rd_data[`DPL_HDR_REG_ERR_FIRST_CODE_MSB:`DPL_HDR_REG_ERR_FIRST_CODE_LSB] =
            err_first_code_value;
        rd_data[`DPL_HDR_REG_ERR_FIRST_FRAME_MSB:`DPL_HDR_REG_ERR_FIRST_FRAME_LSB] =
            err_first_frame_value;
      end
      `DPL_HDR_REG_FRAME_COUNT: begin
        rd_data[`DPL_HDR_REG_FRAME_COUNT_MSB:`DPL_HDR_REG_FRAME_COUNT_LSB] = frame_count_reg;
      end
      default: begin
      end
    endcase
  end

endmodule
