// HDR state reader

`include "dpl_hdr_defs.vh"

module dpl_hdr_rd (
    input wire aclk,
    input wire aresetn,

    // Memory read channels
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [`DPL_HDR_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [ `DPL_HDR_BUS_W-1:0] m_axi_rdata,
    // SLVERR and DECERR both set bit 1, which alone is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       m_axi_rlast,

    // Active set. Widths are whole beats, so the two low bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `DPL_HDR_X_W-1:0] act_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [     `DPL_HDR_Y_W-1:0] act_height,
    input wire [  `DPL_HDR_ADDR_W-1:0] act_base,
    input wire [ `DPL_HDR_PITCH_W-1:0] act_pitch,
    input wire [`DPL_HDR_STRIDE_W-1:0] act_stride,

    // Frame events and tags
    input wire       sof_take,
    input wire       frame_start,
    input wire       frame_restart,
    input wire [1:0] frame_rd_buf,

    // Credits and state beats
    output wire                             state_ok,
    input  wire                             state_take,
    input  wire                             state_pop,
    output wire [`DPL_HDR_STATE_BEAT_W-1:0] state_data,

    output wire rd_error
);

  localparam FIFO_DEPTH = `DPL_HDR_RD_FIFO_DEPTH;
  localparam COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam CREDIT_W = COUNT_W + 1;
  localparam OUT_W = $clog2(`DPL_HDR_OUTSTANDING + 1);
  localparam ROW_WORDS_W = `DPL_HDR_X_W - 3;
  localparam ROW_BEATS_W = `DPL_HDR_X_W - 2;
  localparam HALF_W = `DPL_HDR_BUS_W / 2;
  localparam WORD_ADDR_W = `DPL_HDR_ADDR_W - 5;

  localparam integer FIFO_DEPTH_INT = FIFO_DEPTH;
  localparam integer OUT_MAX_INT = `DPL_HDR_OUTSTANDING;
  localparam [COUNT_W-1:0] FIFO_WORDS = FIFO_DEPTH_INT[COUNT_W-1:0];
  localparam [OUT_W-1:0] OUT_MAX = OUT_MAX_INT[OUT_W-1:0];
  localparam [ROW_WORDS_W-1:0] ONE_WORD = 1;
  localparam [ROW_BEATS_W-1:0] ONE_BEAT = 1;
  localparam [CREDIT_W-1:0] ONE_CREDIT = 1;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] BEAT_SIZE = 3'd5;
  localparam [3:0] READ_CACHE = 4'b0011;

  // Frame mode
  reg                       restart_reg;

  // Address channel and accounting
  reg                       ar_valid_reg;
  reg  [   WORD_ADDR_W-1:0] ar_addr_reg;
  reg  [               3:0] ar_len_reg;
  reg  [         OUT_W-1:0] outstanding_reg;
  reg  [       COUNT_W-1:0] reserved_reg;

  // Read data register
  reg                       r_valid_reg;
  reg                       r_last_reg;
  reg                       r_error_reg;
  reg  [`DPL_HDR_BUS_W-1:0] r_data_reg;

  // Row positions of arrivals and pops, 0 at a row start, and the credits
  reg  [   ROW_WORDS_W-1:0] arrive_left_reg;
  reg  [               1:0] credit_add_reg;
  reg  [      CREDIT_W-1:0] credit_reg;
  reg                       state_ok_reg;
  reg  [   ROW_BEATS_W-1:0] pop_left_reg;
  reg                       pop_odd_reg;

  wire                      burst_valid;
  wire [   WORD_ADDR_W-1:0] burst_addr;
  wire [               4:0] burst_words;
  wire [   ROW_WORDS_W-1:0] row_words;
  wire [   ROW_BEATS_W-1:0] row_beats;
  wire [       COUNT_W-1:0] room_limit;
  wire                      issue;
  wire                      ar_fire;
  wire                      burst_done;
  wire                      push;
  wire [`DPL_HDR_BUS_W-1:0] push_data;
  wire [   ROW_WORDS_W-1:0] arrive_left;
  wire                      arrive_row_last;
  wire [               1:0] arrive_beats;
  wire                      take;
  wire [      CREDIT_W-1:0] credit_sum;
  wire [      CREDIT_W-1:0] credit_next;
  wire                      ok_next;
  wire                      pop_beat;
  wire [   ROW_BEATS_W-1:0] pop_left;
  wire                      pop_row_last;
  wire                      pop;
  wire [`DPL_HDR_BUS_W-1:0] fifo_data;

  // Remember whether the frame reads its state
  always @(posedge aclk) begin
    if (!aresetn) begin
      restart_reg <= 1'b1;
    end else if (frame_start) begin
      restart_reg <= frame_restart;
    end
  end

  // Bursts of the previous buffer
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_hdr_burst u_burst (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .act_width      (act_width),
      .act_height     (act_height),
      .act_base       (act_base),
      .act_pitch      (act_pitch),
      .act_stride     (act_stride),
      .start          (frame_start && !frame_restart),
      .buffer         (frame_rd_buf),
      .burst_valid    (burst_valid),
      .burst_addr     (burst_addr),
      .burst_words    (burst_words),
      .burst_row_end  (),
      .burst_half     (),
      .burst_frame_end(),
      .burst_next     (issue),
      .row_words      (row_words)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue a burst only when the FIFO can take all of its words
  assign room_limit = FIFO_WORDS - {{(COUNT_W - 5) {1'b0}}, burst_words};
  assign issue = burst_valid && !ar_valid_reg && (outstanding_reg != OUT_MAX)
      && (reserved_reg <= room_limit);
  assign ar_fire = ar_valid_reg && m_axi_arready;

  always @(posedge aclk) begin
    if (!aresetn) begin
      ar_valid_reg <= 1'b0;
    end else if (issue) begin
      ar_valid_reg <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (issue) begin
      ar_addr_reg <= burst_addr;
      ar_len_reg  <= burst_words[3:0] - 4'd1;
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_araddr  = {ar_addr_reg, 5'd0};
  assign m_axi_arlen   = {4'd0, ar_len_reg};
  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = READ_CACHE;
  assign m_axi_arprot  = 3'd0;

  // Register read data first, which rready high out of reset allows
  assign m_axi_rready  = aresetn;

  always @(posedge aclk) begin
    if (!aresetn) begin
      r_valid_reg <= 1'b0;
      r_last_reg  <= 1'b0;
      r_error_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid;
      r_last_reg  <= m_axi_rlast;
      r_error_reg <= m_axi_rresp[1];
    end
  end

  always @(posedge aclk) begin
    r_data_reg <= m_axi_rdata;
  end

  // Count bursts from issue to their last beat, and words from issue to pop
  assign burst_done = r_valid_reg && r_last_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      outstanding_reg <= {OUT_W{1'b0}};
      reserved_reg    <= {COUNT_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUT_W - 1) {1'b0}}, issue}
          - {{(OUT_W - 1) {1'b0}}, burst_done};
      reserved_reg <= reserved_reg + (issue ? {{(COUNT_W - 5) {1'b0}}, burst_words} : {COUNT_W{1'b0}})
          - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // Store an error beat as a word with no state
  assign push = r_valid_reg;
  assign push_data = r_error_reg ? {`DPL_HDR_BUS_W{1'b0}} : r_data_reg;
  assign rd_error = r_valid_reg && r_error_reg;

  // Reserved words keep the FIFO from filling and credits keep pops off an
  // empty FIFO, so its flags are left open
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(`DPL_HDR_BUS_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (push),
      .push_data(push_data),
      .full     (),
      .pop      (pop),
      .pop_data (fifo_data),
      .empty    (),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Grant two beats a word, one for a row's last word when the row has an odd beat count
  assign arrive_left = (arrive_left_reg == {ROW_WORDS_W{1'b0}}) ? row_words : arrive_left_reg;
  assign arrive_row_last = (arrive_left == ONE_WORD);
  assign arrive_beats = (arrive_row_last && act_width[2]) ? 2'd1 : 2'd2;

  always @(posedge aclk) begin
    if (!aresetn) begin
      arrive_left_reg <= {ROW_WORDS_W{1'b0}};
    end else if (frame_start) begin
      arrive_left_reg <= {ROW_WORDS_W{1'b0}};
    end else if (push) begin
      arrive_left_reg <= arrive_left - ONE_WORD;
    end
  end

  // Credit a word one cycle after its push, once the FIFO shows it at its head.
  // Both outcomes of state_take are compared ahead, so the front end's
  // admission only selects one.
  assign take = state_take && !restart_reg;
  assign credit_sum = credit_reg + {{(CREDIT_W - 2) {1'b0}}, credit_add_reg};
  assign credit_next = credit_sum - {{(CREDIT_W - 1) {1'b0}}, take};
  assign ok_next = take ? (credit_sum > ONE_CREDIT) : (credit_sum != {CREDIT_W{1'b0}});

  always @(posedge aclk) begin
    if (!aresetn) begin
      credit_add_reg <= 2'd0;
      credit_reg     <= {CREDIT_W{1'b0}};
      state_ok_reg   <= 1'b0;
    end else begin
      credit_add_reg <= push ? arrive_beats : 2'd0;
      if (sof_take) begin
        credit_reg   <= {CREDIT_W{1'b0}};
        state_ok_reg <= 1'b0;
      end else if (frame_start) begin
        credit_reg   <= credit_next;
        state_ok_reg <= frame_restart;
      end else begin
        credit_reg <= credit_next;
        if (!restart_reg) begin
          state_ok_reg <= ok_next;
        end
      end
    end
  end

  assign state_ok = state_ok_reg;

  // Hand out the low half of a word, then the high half
  assign row_beats = act_width[`DPL_HDR_X_W-1:2];
  assign pop_beat = state_pop && !restart_reg;
  assign pop_left = (pop_left_reg == {ROW_BEATS_W{1'b0}}) ? row_beats : pop_left_reg;
  assign pop_row_last = (pop_left == ONE_BEAT);
  assign pop = pop_beat && (pop_odd_reg || pop_row_last);

  always @(posedge aclk) begin
    if (!aresetn) begin
      pop_left_reg <= {ROW_BEATS_W{1'b0}};
      pop_odd_reg  <= 1'b0;
    end else if (frame_start) begin
      pop_left_reg <= {ROW_BEATS_W{1'b0}};
      pop_odd_reg  <= 1'b0;
    end else if (pop_beat) begin
      pop_left_reg <= pop_left - ONE_BEAT;
      pop_odd_reg  <= !pop_odd_reg && !pop_row_last;
    end
  end

  assign state_data = restart_reg ? {`DPL_HDR_STATE_BEAT_W{1'b0}}
      : (pop_odd_reg ? fifo_data[HALF_W+:HALF_W] : fifo_data[0+:HALF_W]);

endmodule
