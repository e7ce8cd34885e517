// Write DMA data channel

`include "dpl_defs.vh"

module dpl_dma_wr #(
    parameter SLOTS     = `DPL_SLOTS,
    parameter JOB_DEPTH = 16
) (
    input wire aclk,
    input wire aresetn,

    // Bursts in address order, and dropped bursts to drain
    input  wire                    job_push,
    input  wire [             2:0] job_slot,
    input  wire [             3:0] job_len,
    input  wire [`DPL_BYTES_W-1:0] job_bytes,
    input  wire                    job_drop,
    output wire                    job_full,

    // Address transfers done
    input wire aw_fire,

    // Slot data
    input  wire [           SLOTS-1:0] word_valid,
    input  wire [SLOTS*`DPL_BUS_W-1:0] word_data,
    output wire [           SLOTS-1:0] word_pop,

    // Write data channel
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    output wire [    `DPL_BUS_W-1:0] m_axi_wdata,
    output wire [`DPL_BUS_BYTES-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,

    output wire idle
);

  localparam JOB_W = 3 + 4 + `DPL_BYTES_W + 1;
  localparam CREDIT_W = $clog2(JOB_DEPTH + 1);

  wire    [         JOB_W-1:0] job_out;
  wire                         job_empty;
  wire    [               2:0] head_slot;
  wire    [               3:0] head_len;
  wire    [  `DPL_BYTES_W-1:0] head_bytes;
  wire                         head_drop;
  wire                         head_last;
  wire                         out_room;
  wire                         out_push;
  wire                         out_load;
  wire    [`DPL_BUS_BYTES-1:0] push_strb;
  reg                          data_ready;
  integer                      i;
  wire                         go;
  wire                         start;
  reg     [    `DPL_BUS_W-1:0] data_sel;
  wire    [`DPL_BUS_BYTES-1:0] strb_last;

  reg     [               3:0] beat_reg;
  reg                          started_reg;
  reg     [      CREDIT_W-1:0] credit_reg;
  reg                          wvalid_reg;
  reg     [    `DPL_BUS_W-1:0] wdata_reg;
  reg     [`DPL_BUS_BYTES-1:0] wstrb_reg;
  reg                          wlast_reg;
  reg                          skid_valid_reg;
  reg     [    `DPL_BUS_W-1:0] skid_data_reg;
  reg     [`DPL_BUS_BYTES-1:0] skid_strb_reg;
  reg                          skid_last_reg;

  // Queue bursts in issue order
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (job_push),
      .push_data({job_slot, job_len, job_bytes, job_drop}),
      .full     (job_full),
      .pop      (go && head_last),
      .pop_data (job_out),
      .empty    (job_empty),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign {head_slot, head_len, head_bytes, head_drop} = job_out;
  assign head_last = (beat_reg == head_len);

  // Move one beat when its data and a place in the output buffer are there.
  // A burst's first beat also waits for its own address transfer, which the
  // credit counts.
  assign out_room = !skid_valid_reg;
  assign go = !job_empty && data_ready
      && (head_drop || (out_room && (started_reg || (credit_reg != {CREDIT_W{1'b0}}))));
  assign start = go && !head_drop && !started_reg;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_pop
      assign word_pop[slot] = go && (head_slot == slot);
    end
  endgenerate

  // Select the slot's data
  always @(*) begin
    data_ready = 1'b0;
    data_sel   = {`DPL_BUS_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (head_slot == i[2:0]) begin
        data_ready = word_valid[i];
        data_sel   = word_data[i*`DPL_BUS_W+:`DPL_BUS_W];
      end
    end
  end

  // Build the strobe of a line's last word
  genvar lane;
  generate
    for (lane = 0; lane < `DPL_BUS_BYTES; lane = lane + 1) begin : g_strb
      assign strb_last[lane] = (head_bytes > lane);
    end
  endgenerate

  // Track the beat within the burst
  always @(posedge aclk) begin
    if (!aresetn) begin
      beat_reg    <= 4'd0;
      started_reg <= 1'b0;
      credit_reg  <= {CREDIT_W{1'b0}};
    end else begin
      if (go) begin
        beat_reg    <= head_last ? 4'd0 : beat_reg + 4'd1;
        started_reg <= !head_last && !head_drop;
      end
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, aw_fire}
          - {{(CREDIT_W - 1) {1'b0}}, start};
    end
  end

  // Drive the channel from registers, with a skid register behind them so
  // that wready only enables the output registers
  assign out_push  = go && !head_drop;
  assign out_load  = !wvalid_reg || m_axi_wready;
  assign push_strb = head_last ? strb_last : {`DPL_BUS_BYTES{1'b1}};

  always @(posedge aclk) begin
    if (!aresetn) begin
      wvalid_reg     <= 1'b0;
      wstrb_reg      <= {`DPL_BUS_BYTES{1'b0}};
      wlast_reg      <= 1'b0;
      skid_valid_reg <= 1'b0;
      skid_strb_reg  <= {`DPL_BUS_BYTES{1'b0}};
      skid_last_reg  <= 1'b0;
    end else begin
      if (out_load) begin
        wvalid_reg     <= skid_valid_reg || out_push;
        wstrb_reg      <= skid_valid_reg ? skid_strb_reg : push_strb;
        wlast_reg      <= skid_valid_reg ? skid_last_reg : head_last;
        skid_valid_reg <= 1'b0;
      end else if (out_push) begin
        skid_valid_reg <= 1'b1;
        skid_strb_reg  <= push_strb;
        skid_last_reg  <= head_last;
      end
    end
  end

  always @(posedge aclk) begin
    if (out_load) begin
      wdata_reg <= skid_valid_reg ? skid_data_reg : data_sel;
    end
    if (!out_load && out_push) begin
      skid_data_reg <= data_sel;
    end
  end

  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata = wdata_reg;
  assign m_axi_wstrb = wstrb_reg;
  assign m_axi_wlast = wlast_reg;

  assign idle = job_empty && !wvalid_reg && !skid_valid_reg;

endmodule
