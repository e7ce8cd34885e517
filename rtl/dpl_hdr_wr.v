// HDR state writer

`include "dpl_hdr_defs.vh"

module dpl_hdr_wr #(
    parameter IN_FLIGHT = 20,
    parameter DEPTH     = 64
) (
    input wire aclk,
    input wire aresetn,

    // Memory write channels
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    output wire [   `DPL_HDR_ADDR_W-1:0] m_axi_awaddr,
    output wire [                   7:0] m_axi_awlen,
    output wire [                   2:0] m_axi_awsize,
    output wire [                   1:0] m_axi_awburst,
    output wire [                   3:0] m_axi_awcache,
    output wire [                   2:0] m_axi_awprot,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    output wire [    `DPL_HDR_BUS_W-1:0] m_axi_wdata,
    output wire [`DPL_HDR_BUS_BYTES-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    // SLVERR and DECERR both set bit 1, which alone is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Active set
    input wire [     `DPL_HDR_X_W-1:0] act_width,
    input wire [     `DPL_HDR_Y_W-1:0] act_height,
    input wire [  `DPL_HDR_ADDR_W-1:0] act_base,
    input wire [ `DPL_HDR_PITCH_W-1:0] act_pitch,
    input wire [`DPL_HDR_STRIDE_W-1:0] act_stride,

    // Frame start and its buffer
    input wire       frame_start,
    input wire [1:0] frame_wr_buf,

    // New state beats. The walker knows the frame's last burst, so the end of
    // frame is not read.
    input wire                             s_valid,
    input wire                             s_eol,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                             s_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`DPL_HDR_STATE_BEAT_W-1:0] s_state,

    output wire wr_space_ok,
    output wire wr_frame_done,
    output wire wr_error
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam BEATS_W = COUNT_W + 1;
  localparam OUT_W = $clog2(`DPL_HDR_OUTSTANDING + 1);
  localparam HALF_W = `DPL_HDR_BUS_W / 2;
  localparam WORD_ADDR_W = `DPL_HDR_ADDR_W - 5;
  localparam JOB_W = 5;
  localparam OUT_DATA_W = `DPL_HDR_BUS_W + 2;

  localparam integer DEPTH_INT = DEPTH;
  localparam integer OUT_MAX_INT = `DPL_HDR_OUTSTANDING;
  localparam integer SPACE_BEATS_INT = IN_FLIGHT + 2;
  localparam [COUNT_W-1:0] DEPTH_WORDS = DEPTH_INT[COUNT_W-1:0];
  localparam [OUT_W-1:0] OUT_MAX = OUT_MAX_INT[OUT_W-1:0];
  localparam [OUT_W-1:0] OUT_ONE = 1;
  localparam [BEATS_W-1:0] SPACE_BEATS = SPACE_BEATS_INT[BEATS_W-1:0];
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] BEAT_SIZE = 3'd5;
  localparam [3:0] WRITE_CACHE = 4'b0011;
  localparam [`DPL_HDR_BUS_BYTES-1:0] STRB_FULL = {`DPL_HDR_BUS_BYTES{1'b1}};
  localparam [`DPL_HDR_BUS_BYTES-1:0] STRB_HALF = {
    {(`DPL_HDR_BUS_BYTES / 2) {1'b0}}, {(`DPL_HDR_BUS_BYTES / 2) {1'b1}}
  };

  // Packer
  reg                       hold_valid_reg;
  reg  [        HALF_W-1:0] hold_reg;

  // Issue and accounting
  reg  [       COUNT_W-1:0] ready_words_reg;
  reg                       aw_valid_reg;
  reg  [   WORD_ADDR_W-1:0] aw_addr_reg;
  reg  [               3:0] aw_len_reg;
  reg  [         OUT_W-1:0] outstanding_reg;
  reg                       last_issued_reg;
  reg                       space_ok_reg;

  // Data channel
  reg  [               3:0] beat_reg;
  reg                       started_reg;
  reg  [         OUT_W-1:0] aw_credit_reg;

  // Response register
  reg                       b_valid_reg;
  reg                       b_error_reg;

  wire                      push;
  wire [`DPL_HDR_BUS_W-1:0] push_data;
  wire [       COUNT_W-1:0] fifo_count;
  wire                      fifo_empty;
  wire [`DPL_HDR_BUS_W-1:0] fifo_data;
  wire [       BEATS_W-1:0] free_beats;
  wire                      burst_valid;
  wire [   WORD_ADDR_W-1:0] burst_addr;
  wire [               4:0] burst_words;
  wire                      burst_half;
  wire                      burst_frame_end;
  wire                      issue;
  wire                      aw_fire;
  wire                      job_empty;
  wire [         JOB_W-1:0] job_out;
  wire                      head_half;
  wire [               3:0] head_len;
  wire                      head_last;
  wire                      out_ready;
  wire                      go;
  wire                      start;
  wire                      out_valid;
  wire [    OUT_DATA_W-1:0] out_data;
  wire                      out_half;

  // Pack two beats a word, and end an odd row with a half word
  assign push = s_valid && (hold_valid_reg || s_eol);
  assign push_data = hold_valid_reg ? {s_state, hold_reg} : {{HALF_W{1'b0}}, s_state};

  always @(posedge aclk) begin
    if (!aresetn) begin
      hold_valid_reg <= 1'b0;
    end else if (s_valid) begin
      hold_valid_reg <= !hold_valid_reg && !s_eol;
    end
  end

  always @(posedge aclk) begin
    if (s_valid && !hold_valid_reg) begin
      hold_reg <= s_state;
    end
  end

  // Hold words until their burst goes. wr_space_ok keeps the FIFO from
  // filling, so its full flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(`DPL_HDR_BUS_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (push),
      .push_data(push_data),
      .full     (),
      .pop      (go),
      .pop_data (fifo_data),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Keep room for every beat that can still be in flight
  assign free_beats = {DEPTH_WORDS - fifo_count, 1'b0} - {{(BEATS_W - 1) {1'b0}}, hold_valid_reg};

  always @(posedge aclk) begin
    if (!aresetn) begin
      space_ok_reg <= 1'b0;
    end else begin
      space_ok_reg <= (free_beats >= SPACE_BEATS);
    end
  end

  assign wr_space_ok = space_ok_reg;

  // Bursts of the buffer being written
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_hdr_burst u_burst (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .act_width      (act_width),
      .act_height     (act_height),
      .act_base       (act_base),
      .act_pitch      (act_pitch),
      .act_stride     (act_stride),
      .start          (frame_start),
      .buffer         (frame_wr_buf),
      .burst_valid    (burst_valid),
      .burst_addr     (burst_addr),
      .burst_words    (burst_words),
      .burst_row_end  (),
      .burst_half     (burst_half),
      .burst_frame_end(burst_frame_end),
      .burst_next     (issue),
      .row_words      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue a burst once all of its words are in the FIFO
  assign issue = burst_valid && !aw_valid_reg && (outstanding_reg != OUT_MAX)
      && (ready_words_reg >= {{(COUNT_W - 5) {1'b0}}, burst_words});
  assign aw_fire = aw_valid_reg && m_axi_awready;

  always @(posedge aclk) begin
    if (!aresetn) begin
      ready_words_reg <= {COUNT_W{1'b0}};
    end else begin
      ready_words_reg <= ready_words_reg + {{(COUNT_W - 1) {1'b0}}, push}
          - (issue ? {{(COUNT_W - 5) {1'b0}}, burst_words} : {COUNT_W{1'b0}});
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_valid_reg <= 1'b0;
    end else if (issue) begin
      aw_valid_reg <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (issue) begin
      aw_addr_reg <= burst_addr;
      aw_len_reg  <= burst_words[3:0] - 4'd1;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awaddr  = {aw_addr_reg, 5'd0};
  assign m_axi_awlen   = {4'd0, aw_len_reg};
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = WRITE_CACHE;
  assign m_axi_awprot  = 3'd0;

  // Queue burst lengths for the data channel. No more bursts than the
  // outstanding limit are ever queued, so its full flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(`DPL_HDR_OUTSTANDING)
  ) u_job_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (issue),
      .push_data({burst_half, burst_words[3:0] - 4'd1}),
      .full     (),
      .pop      (go && head_last),
      .pop_data (job_out),
      .empty    (job_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {head_half, head_len} = job_out;
  assign head_last = (beat_reg == head_len);

  // Move one word when it is there and the output has room. A burst's first
  // word also waits for its own address transfer, which the credit counts.
  assign go = !job_empty && !fifo_empty && out_ready
      && (started_reg || (aw_credit_reg != {OUT_W{1'b0}}));
  assign start = go && !started_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      beat_reg      <= 4'd0;
      started_reg   <= 1'b0;
      aw_credit_reg <= {OUT_W{1'b0}};
    end else begin
      if (go) begin
        beat_reg    <= head_last ? 4'd0 : beat_reg + 4'd1;
        started_reg <= !head_last;
      end
      aw_credit_reg <= aw_credit_reg + {{(OUT_W - 1) {1'b0}}, aw_fire}
          - {{(OUT_W - 1) {1'b0}}, start};
    end
  end

  // Drive the channel from a register slice, so wready only enables registers
  dpl_skid #(
      .WIDTH(OUT_DATA_W)
  ) u_out (
      .aclk   (aclk),
      .aresetn(aresetn),
      .s_valid(go),
      .s_ready(out_ready),
      .s_data ({head_last, head_half && head_last, fifo_data}),
      .m_valid(out_valid),
      .m_ready(m_axi_wready),
      .m_data (out_data)
  );

  assign out_half     = out_data[`DPL_HDR_BUS_W];
  assign m_axi_wvalid = out_valid;
  assign m_axi_wdata  = out_data[`DPL_HDR_BUS_W-1:0];
  assign m_axi_wstrb  = out_half ? STRB_HALF : STRB_FULL;
  assign m_axi_wlast  = out_data[`DPL_HDR_BUS_W+1];

  // Register the response first, which bready high out of reset allows
  assign m_axi_bready = aresetn;

  always @(posedge aclk) begin
    if (!aresetn) begin
      b_valid_reg <= 1'b0;
      b_error_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid;
      b_error_reg <= m_axi_bresp[1];
    end
  end

  // Count bursts from issue to response, and close the frame on its last one
  always @(posedge aclk) begin
    if (!aresetn) begin
      outstanding_reg <= {OUT_W{1'b0}};
      last_issued_reg <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUT_W - 1) {1'b0}}, issue}
          - {{(OUT_W - 1) {1'b0}}, b_valid_reg};
      if (issue && burst_frame_end) begin
        last_issued_reg <= 1'b1;
      end else if (wr_frame_done) begin
        last_issued_reg <= 1'b0;
      end
    end
  end

  assign wr_frame_done = b_valid_reg && last_issued_reg && (outstanding_reg == OUT_ONE);
  assign wr_error = b_valid_reg && b_error_reg;

endmodule
