// Color-polarization control and status registers

`include "dpl_cpd_defs.vh"
`include "dpl_cpd_regs.vh"

module dpl_cpd_reg (
    input wire aclk,
    input wire aresetn,

    // AXI4-Lite
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0] s_axil_awaddr,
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
    input  wire [`DPL_CPD_AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output reg                             irq,

    // Settings
    output reg                          cfg_enable,
    output wire [     `DPL_CPD_X_W-1:0] nxt_width,
    output wire [     `DPL_CPD_Y_W-1:0] nxt_height,
    output wire [     `DPL_CPD_X_W-1:0] act_width,
    output wire [     `DPL_CPD_Y_W-1:0] act_height,
    output wire [                  1:0] act_bits,
    output wire                         act_mode,
    output wire [   `DPL_CPD_MAP_W-1:0] act_map,
    output wire [`DPL_CPD_BLACKS_W-1:0] act_black,
    output wire [ `DPL_CPD_GAINS_W-1:0] act_gain,

    // Frame events
    input wire                      fe_sof_take,
    input wire [`DPL_CPD_ERR_W-1:0] fe_err,
    input wire                      frame_done,
    input wire                      pipe_idle
);

  localparam AW = `DPL_CPD_AXIL_ADDR_W;
  localparam COUNT_W = 16;
  localparam IRQ_W = `DPL_CPD_REG_IRQ_ALL_MSB + 1;
  localparam ERR_W = `DPL_CPD_ERR_W;
  localparam CODE_W = `DPL_CPD_REG_ERR_FIRST_CODE_MSB + 1;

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
  wire        pending;
  wire        commit_taken;
  wire [31:0] set_rd_data;

  dpl_cpd_reg_set u_set (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .wr_en       (wr_en),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .wr_strb     (wr_strb),
      .rd_addr     (rd_addr),
      .rd_data     (set_rd_data),
      .fe_sof_take (fe_sof_take),
      .pending     (pending),
      .commit_taken(commit_taken),
      .nxt_width   (nxt_width),
      .nxt_height  (nxt_height),
      .act_width   (act_width),
      .act_height  (act_height),
      .act_bits    (act_bits),
      .act_mode    (act_mode),
      .act_map     (act_map),
      .act_black   (act_black),
      .act_gain    (act_gain)
  );

  // Control and status state
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [ERR_W-1:0] err_reg;
  reg [CODE_W-1:0] err_first_code_reg;
  reg [COUNT_W-1:0] err_first_frame_reg;
  reg [COUNT_W-1:0] frame_count_reg;
  reg [COUNT_W-1:0] frames_done_reg;

  // Decode the writes to the control registers, each field in byte 0
  wire low_byte = wr_en && wr_strb[0];
  wire ctrl_write = low_byte && (wr_addr == `DPL_CPD_REG_CTRL);
  wire irq_enable_write = low_byte && (wr_addr == `DPL_CPD_REG_IRQ_ENABLE);
  wire irq_status_write = low_byte && (wr_addr == `DPL_CPD_REG_IRQ_STATUS);
  wire err_write = low_byte && (wr_addr == `DPL_CPD_REG_ERR);

  wire [IRQ_W-1:0] irq_clear = irq_status_write ? wr_data[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [ERR_W-1:0] err_clear =
      err_write ? wr_data[`DPL_CPD_REG_ERR_ALL_MSB:`DPL_CPD_REG_ERR_ALL_LSB] : {ERR_W{1'b0}};

  // Delay the clears of ERR and GEOM_ERR by one cycle. The front end registers
  // each geometry code, so a code arrives here one cycle after its event, and
  // the delayed clear meets it in the order of the event's own cycle. Reads and
  // irq see these bits with the late update applied.
  reg [ERR_W-1:0] err_clear_reg;
  reg geom_clear_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      err_clear_reg  <= {ERR_W{1'b0}};
      geom_clear_reg <= 1'b0;
    end else begin
      err_clear_reg  <= err_clear;
      geom_clear_reg <= irq_clear[`DPL_CPD_REG_IRQ_GEOM_ERR_BIT];
    end
  end

  // Control
  always @(posedge aclk) begin
    if (!aresetn) begin
      cfg_enable     <= 1'b0;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      if (ctrl_write) begin
        cfg_enable <= wr_data[`DPL_CPD_REG_CTRL_ENABLE_BIT];
      end
      if (irq_enable_write) begin
        irq_enable_reg <= wr_data[IRQ_W-1:0];
      end
    end
  end

  // Count frames started and frames done
  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_count_reg <= {COUNT_W{1'b0}};
      frames_done_reg <= {COUNT_W{1'b0}};
    end else begin
      if (fe_sof_take) begin
        frame_count_reg <= frame_count_reg + 1'b1;
      end
      if (frame_done) begin
        frames_done_reg <= frames_done_reg + 1'b1;
      end
    end
  end

  // Interrupts. An event in the cycle of its clear keeps the bit set.
  reg [IRQ_W-1:0] irq_set;
  reg [IRQ_W-1:0] irq_clear_now;
  reg [IRQ_W-1:0] irq_status_now;

  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`DPL_CPD_REG_IRQ_FRAME_DONE_BIT] = frame_done;
    irq_set[`DPL_CPD_REG_IRQ_COMMIT_TAKEN_BIT] = commit_taken;

    // Apply the late geometry code and clear to GEOM_ERR
    irq_clear_now = irq_clear;
    irq_clear_now[`DPL_CPD_REG_IRQ_GEOM_ERR_BIT] = 1'b0;
    irq_status_now = irq_status_reg;
    irq_status_now[`DPL_CPD_REG_IRQ_GEOM_ERR_BIT] =
        (irq_status_reg[`DPL_CPD_REG_IRQ_GEOM_ERR_BIT] && !geom_clear_reg) || (|fe_err);
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq            <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_now & ~irq_clear_now) | irq_set;
      irq            <= |(irq_status_now & irq_enable_reg);
    end
  end

  // Errors. A code becomes the first error when ERR is empty after the clear
  // of the event's cycle. The frame count then already includes a frame that
  // the event started, so one less than the count names the frame open at the
  // event.
  wire [ERR_W-1:0] err_left = err_reg & ~err_clear_reg;
  wire [ERR_W-1:0] err_now = err_left | fe_err;
  wire err_first_take = (|fe_err) && !(|err_left);
  reg [CODE_W-1:0] err_lowest;
  integer code;

  always @(*) begin
    err_lowest = {CODE_W{1'b0}};
    for (code = ERR_W; code >= 1; code = code - 1) begin
      if (fe_err[code-1]) begin
        err_lowest = code[CODE_W-1:0];
      end
    end
  end

  wire [CODE_W-1:0] err_first_code_now = err_first_take ? err_lowest : err_first_code_reg;
  wire [COUNT_W-1:0] err_first_frame_now =
      err_first_take ? frame_count_reg - 1'b1 : err_first_frame_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      err_reg             <= {ERR_W{1'b0}};
      err_first_code_reg  <= {CODE_W{1'b0}};
      err_first_frame_reg <= {COUNT_W{1'b0}};
    end else begin
      err_reg             <= err_now;
      err_first_code_reg  <= err_first_code_now;
      err_first_frame_reg <= err_first_frame_now;
    end
  end

  // Read the registers
  always @(*) begin
    rd_data = set_rd_data;
    case (rd_addr)
      `DPL_CPD_REG_ID: rd_data = `DPL_CPD_REG_ID_VALUE;
      `DPL_CPD_REG_VERSION: rd_data = `DPL_CPD_REG_VERSION_VALUE;
      `DPL_CPD_REG_CTRL: rd_data[`DPL_CPD_REG_CTRL_ENABLE_BIT] = cfg_enable;
      `DPL_CPD_REG_STATUS: begin
        rd_data[`DPL_CPD_REG_STATUS_IDLE_BIT] = pipe_idle;
        rd_data[`DPL_CPD_REG_STATUS_PENDING_BIT] = pending;
        rd_data[`DPL_CPD_REG_STATUS_FRAME_MSB:`DPL_CPD_REG_STATUS_FRAME_LSB] = frames_done_reg;
      end
      `DPL_CPD_REG_IRQ_STATUS: rd_data[IRQ_W-1:0] = irq_status_now;
      `DPL_CPD_REG_IRQ_ENABLE: rd_data[IRQ_W-1:0] = irq_enable_reg;
      `DPL_CPD_REG_ERR: rd_data[`DPL_CPD_REG_ERR_ALL_MSB:`DPL_CPD_REG_ERR_ALL_LSB] = err_now;
      `DPL_CPD_REG_ERR_FIRST: begin
        rd_data[`DPL_CPD_REG_ERR_FIRST_CODE_MSB:`DPL_CPD_REG_ERR_FIRST_CODE_LSB] =
            err_first_code_now;
        rd_data[`DPL_CPD_REG_ERR_FIRST_FRAME_MSB:`DPL_CPD_REG_ERR_FIRST_FRAME_LSB] =
            err_first_frame_now;
      end
      `DPL_CPD_REG_FRAME_COUNT: begin
        rd_data[`DPL_CPD_REG_FRAME_COUNT_MSB:`DPL_CPD_REG_FRAME_COUNT_LSB] = frame_count_reg;
      end
      default: begin
      end
    endcase
  end

endmodule
