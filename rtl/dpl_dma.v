// Write DMA

`include "dpl_defs.vh"

module dpl_dma #(
    parameter SLOTS           = `DPL_SLOTS,
    parameter WORD_DEPTH      = 128,
    parameter FLIGHT_BEATS    = 128,
    parameter MAX_OUTSTANDING = 16,
    parameter STAMP_W         = 10
) (
    input wire aclk,
    input wire aresetn,

    // Memory write master
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [   `DPL_ADDR_W-1:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    output wire [    `DPL_BUS_W-1:0] m_axi_wdata,
    output wire [`DPL_BUS_BYTES-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    input  wire [               1:0] m_axi_bresp,

    // Active configuration. The packer alone decodes the formats, and the DMA
    // writes whatever words arrive.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   SLOTS*`DPL_FMT_W-1:0] act_plane_fmt,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  SLOTS*`DPL_ADDR_W-1:0] act_plane_base,
    input wire [SLOTS*`DPL_STRIDE_W-1:0] act_plane_stride,
    input wire [ SLOTS*`DPL_PITCH_W-1:0] act_plane_pitch,
    input wire [                    7:0] act_burst_age,

    // Frame events
    input  wire                    frame_start,
    input  wire [`DPL_FRAME_W-1:0] frame_number,
    input  wire                    frame_end,
    output wire                    entry_free,
    output wire                    space_ok,

    // Packed plane words
    input wire [             SLOTS-1:0] s_word_valid,
    input wire [  SLOTS*`DPL_BUS_W-1:0] s_word_data,
    input wire [SLOTS*`DPL_BYTES_W-1:0] s_word_bytes,
    input wire [             SLOTS-1:0] s_word_eol,
    input wire [             SLOTS-1:0] s_word_eof,

    // Status
    output wire                    frame_done,
    output wire [`DPL_FRAME_W-1:0] done_frame,
    output wire [             1:0] done_slot,
    output wire                    err,
    output wire [`DPL_FRAME_W-1:0] err_frame,
    output wire                    idle
);

  localparam ENTRIES = 2;
  localparam WORD_ADDR_W = `DPL_ADDR_W - 5;
  localparam COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam PEND_W = $clog2(SLOTS * WORD_DEPTH + MAX_OUTSTANDING + SLOTS + 1);
  localparam STEP_W = `DPL_STRIDE_W - 5;
  localparam BASE_LO_W = 15;
  localparam BASE_HI_W = WORD_ADDR_W - BASE_LO_W;
  localparam OFFSET_W = `DPL_PITCH_W - 4;

  // A slot keeps room for every word still in flight after space_ok falls.
  // Each beat yields at most half a word, and four words cover the register
  // delay of space_ok and the packer's partial words.
  localparam integer HEADROOM = FLIGHT_BEATS / 2 + 4;
  localparam integer SPACE_LIMIT_INT = WORD_DEPTH - HEADROOM;
  localparam [COUNT_W-1:0] SPACE_LIMIT = SPACE_LIMIT_INT[COUNT_W-1:0];
  localparam integer MAX_OUT_INT = MAX_OUTSTANDING;
  localparam [OUT_W-1:0] MAX_OUT = MAX_OUT_INT[OUT_W-1:0];

  localparam [1:0] RING_LAST = 2'd2;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] BEAT_SIZE = 3'd5;
  localparam [3:0] WRITE_CACHE = 4'b0011;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  integer                          i;
  integer                          j;

  // Frame entries
  reg     [           ENTRIES-1:0] entry_valid_reg;
  reg     [           ENTRIES-1:0] entry_ready_reg;
  reg     [           ENTRIES-1:0] entry_ended_reg;
  reg     [           ENTRIES-1:0] entry_aborted_reg;
  reg     [      `DPL_FRAME_W-1:0] entry_frame_reg   [0:ENTRIES-1];
  reg     [                   1:0] entry_ring_reg    [0:ENTRIES-1];
  reg     [                   7:0] entry_age_reg     [0:ENTRIES-1];
  reg     [      SLOTS*STEP_W-1:0] entry_stride_reg  [0:ENTRIES-1];
  reg     [ SLOTS*WORD_ADDR_W-1:0] entry_base_reg    [0:ENTRIES-1];
  reg     [            PEND_W-1:0] entry_pending_reg [0:ENTRIES-1];
  reg                              alloc_ptr_reg;
  reg                              in_ptr_reg;
  reg                              head_ptr_reg;
  reg                              loaded_reg;
  reg     [                   1:0] ring_reg;

  // Frame base pipeline
  reg                              capture_reg;
  reg                              sum_low_reg;
  reg                              sum_high_reg;
  reg                              calc_entry_reg;
  reg     [ SLOTS*WORD_ADDR_W-1:0] calc_base_reg;
  reg     [    SLOTS*OFFSET_W-1:0] calc_offset_reg;
  reg     [   SLOTS*BASE_LO_W-1:0] calc_low_reg;
  reg     [             SLOTS-1:0] calc_carry_reg;

  // Issue and response
  reg                              aw_valid_reg;
  reg     [       WORD_ADDR_W-1:0] aw_addr_reg;
  reg     [                   3:0] aw_len_reg;
  reg                              aw_tag_reg;
  reg     [             OUT_W-1:0] outstanding_reg;
  reg     [           STAMP_W-1:0] stamp_reg;
  reg                              space_ok_reg;
  reg                              frame_done_reg;
  reg     [      `DPL_FRAME_W-1:0] done_frame_reg;
  reg     [                   1:0] done_slot_reg;
  reg                              err_reg;
  reg                              drop_done_reg;
  reg                              b_valid_reg;
  reg                              b_error_reg;
  reg                              drop_tag_reg;
  reg     [      `DPL_FRAME_W-1:0] err_frame_reg;

  // Slot signals
  wire                             load;
  wire    [             SLOTS-1:0] burst_open;
  wire    [             SLOTS-1:0] desc_valid;
  wire    [ SLOTS*WORD_ADDR_W-1:0] desc_addr;
  wire    [           SLOTS*4-1:0] desc_len;
  wire    [SLOTS*`DPL_BYTES_W-1:0] desc_bytes;
  wire    [             SLOTS-1:0] desc_tag;
  wire    [     SLOTS*STAMP_W-1:0] desc_stamp;
  wire    [             SLOTS-1:0] desc_drop;
  wire    [             SLOTS-1:0] word_valid;
  wire    [  SLOTS*`DPL_BUS_W-1:0] word_data;
  wire    [             SLOTS-1:0] word_pop;
  wire    [     SLOTS*COUNT_W-1:0] word_count;

  // Issue signals
  wire                             job_full;
  wire                             wr_idle;
  wire                             aw_open;
  wire    [             SLOTS-1:0] eligible;
  reg     [             SLOTS-1:0] oldest;
  reg     [             SLOTS-1:0] first;
  wire    [             SLOTS-1:0] grant;
  reg     [       WORD_ADDR_W-1:0] sel_addr;
  reg     [                   3:0] sel_len;
  reg     [      `DPL_BYTES_W-1:0] sel_bytes;
  reg                              sel_tag;
  reg                              sel_drop;
  reg     [                   2:0] sel_slot;
  wire                             issue;
  wire                             issue_send;
  wire                             issue_drop;
  wire                             aw_fire;
  wire                             b_fire;
  wire                             b_error;
  wire                             b_tag;
  wire                             tag_empty;
  wire    [             OUT_W-1:0] outstanding_next;
  reg     [                   2:0] opened_count;
  wire                             done_fire;
  reg                              space_ok_next;

  // Ring slot of the next frame
  always @(posedge aclk) begin
    if (!aresetn) begin
      ring_reg <= 2'd0;
    end else if (frame_start) begin
      ring_reg <= (ring_reg == RING_LAST) ? 2'd0 : ring_reg + 2'd1;
    end
  end

  // Compute each plane's frame base over three cycles. The configuration is
  // read the cycle after frame_start, when the active set is settled.
  always @(posedge aclk) begin
    if (!aresetn) begin
      capture_reg    <= 1'b0;
      sum_low_reg    <= 1'b0;
      sum_high_reg   <= 1'b0;
      calc_entry_reg <= 1'b0;
    end else begin
      capture_reg  <= frame_start;
      sum_low_reg  <= capture_reg;
      sum_high_reg <= sum_low_reg;
      if (frame_start) begin
        calc_entry_reg <= alloc_ptr_reg;
      end
    end
  end

  always @(posedge aclk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (capture_reg) begin
        calc_base_reg[i*WORD_ADDR_W+:WORD_ADDR_W] <= act_plane_base[i*`DPL_ADDR_W+5+:WORD_ADDR_W];
        case (entry_ring_reg[calc_entry_reg])
          2'd0: calc_offset_reg[i*OFFSET_W+:OFFSET_W] <= {OFFSET_W{1'b0}};
          2'd1:
          calc_offset_reg[i*OFFSET_W+:OFFSET_W] <= {
            1'b0, act_plane_pitch[i*`DPL_PITCH_W+5+:OFFSET_W-1]
          };
          default:
          calc_offset_reg[i*OFFSET_W+:OFFSET_W] <= {
            act_plane_pitch[i*`DPL_PITCH_W+5+:OFFSET_W-1], 1'b0
          };
        endcase
      end
      if (sum_low_reg) begin
        {calc_carry_reg[i], calc_low_reg[i*BASE_LO_W+:BASE_LO_W]} <=
            {1'b0, calc_base_reg[i*WORD_ADDR_W+:BASE_LO_W]}
            + {1'b0, calc_offset_reg[i*OFFSET_W+:BASE_LO_W]};
      end
    end
  end

  // Frame entries
  always @(posedge aclk) begin
    if (!aresetn) begin
      entry_valid_reg   <= {ENTRIES{1'b0}};
      entry_ready_reg   <= {ENTRIES{1'b0}};
      entry_ended_reg   <= {ENTRIES{1'b0}};
      entry_aborted_reg <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        entry_frame_reg[i]   <= {`DPL_FRAME_W{1'b0}};
        entry_ring_reg[i]    <= 2'd0;
        entry_age_reg[i]     <= 8'd0;
        entry_pending_reg[i] <= {PEND_W{1'b0}};
      end
      alloc_ptr_reg <= 1'b0;
      in_ptr_reg    <= 1'b0;
      head_ptr_reg  <= 1'b0;
      loaded_reg    <= 1'b0;
    end else begin

      // Take an entry at the frame start
      if (frame_start) begin
        entry_valid_reg[alloc_ptr_reg]   <= 1'b1;
        entry_ready_reg[alloc_ptr_reg]   <= 1'b0;
        entry_ended_reg[alloc_ptr_reg]   <= 1'b0;
        entry_aborted_reg[alloc_ptr_reg] <= 1'b0;
        entry_ring_reg[alloc_ptr_reg]    <= ring_reg;
        alloc_ptr_reg                    <= ~alloc_ptr_reg;
      end

      // Capture the frame's settings
      if (capture_reg) begin
        entry_frame_reg[calc_entry_reg] <= frame_number;
        entry_age_reg[calc_entry_reg]   <= act_burst_age;
      end
      if (sum_high_reg) begin
        entry_ready_reg[calc_entry_reg] <= 1'b1;
      end

      // Follow the frame that words arrive for
      if (frame_end) begin
        entry_ended_reg[in_ptr_reg] <= 1'b1;
        in_ptr_reg                  <= ~in_ptr_reg;
        loaded_reg                  <= 1'b0;
      end else if (load) begin
        loaded_reg <= 1'b1;
      end

      // Abort a frame on its first error response
      if (b_fire && b_error) begin
        entry_aborted_reg[b_tag] <= 1'b1;
      end

      // Count bursts opened and not yet answered or dropped
      for (i = 0; i < ENTRIES; i = i + 1) begin
        entry_pending_reg[i] <= entry_pending_reg[i]
            + ((in_ptr_reg == i[0]) ? {{(PEND_W - 3) {1'b0}}, opened_count} : {PEND_W{1'b0}})
            - {{(PEND_W - 1) {1'b0}}, (drop_done_reg && (drop_tag_reg == i[0]))}
            - {{(PEND_W - 1) {1'b0}}, (b_fire && (b_tag == i[0]))};
      end

      // Retire the oldest frame
      if (done_fire) begin
        entry_valid_reg[head_ptr_reg]   <= 1'b0;
        entry_aborted_reg[head_ptr_reg] <= 1'b0;
        head_ptr_reg                    <= ~head_ptr_reg;
      end
    end
  end

  // Per-entry settings that need no reset
  always @(posedge aclk) begin
    if (capture_reg) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        entry_stride_reg[calc_entry_reg][i*STEP_W+:STEP_W] <=
            act_plane_stride[i*`DPL_STRIDE_W+5+:STEP_W];
      end
    end
    if (sum_high_reg) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        entry_base_reg[calc_entry_reg][i*WORD_ADDR_W+:WORD_ADDR_W] <= {
          calc_base_reg[i*WORD_ADDR_W+BASE_LO_W+:BASE_HI_W]
              + {{(BASE_HI_W - OFFSET_W + BASE_LO_W) {1'b0}},
                 calc_offset_reg[i*OFFSET_W+BASE_LO_W+:OFFSET_W-BASE_LO_W]}
              + {{(BASE_HI_W - 1) {1'b0}}, calc_carry_reg[i]},
          calc_low_reg[i*BASE_LO_W+:BASE_LO_W]
        };
      end
    end
  end

  // Load a frame's addresses once its entry is ready. The entry in the input
  // position can still hold the frame before last, which has ended.
  assign load = !loaded_reg && entry_valid_reg[in_ptr_reg] && entry_ready_reg[in_ptr_reg]
      && !entry_ended_reg[in_ptr_reg] && !frame_end;

  // Count bursts opened this cycle
  always @(*) begin
    opened_count = 3'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      opened_count = opened_count + {2'd0, burst_open[i]};
    end
  end

  // Free-running arrival stamp
  always @(posedge aclk) begin
    if (!aresetn) begin
      stamp_reg <= {STAMP_W{1'b0}};
    end else begin
      stamp_reg <= stamp_reg + 1'b1;
    end
  end

  // Plane slots
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      dpl_dma_slot #(
          .DEPTH  (WORD_DEPTH),
          .STAMP_W(STAMP_W)
      ) u_slot (
          .aclk        (aclk),
          .aresetn     (aresetn),
          .s_word_valid(s_word_valid[slot]),
          .s_word_data (s_word_data[slot*`DPL_BUS_W+:`DPL_BUS_W]),
          .s_word_bytes(s_word_bytes[slot*`DPL_BYTES_W+:`DPL_BYTES_W]),
          .s_word_eol  (s_word_eol[slot]),
          .s_word_eof  (s_word_eof[slot]),
          .frame_end   (frame_end),
          .load        (load),
          .load_base   (entry_base_reg[in_ptr_reg][slot*WORD_ADDR_W+:WORD_ADDR_W]),
          .in_stride   (entry_stride_reg[in_ptr_reg][slot*STEP_W+:STEP_W]),
          .in_age      (entry_age_reg[in_ptr_reg]),
          .in_tag      (in_ptr_reg),
          .in_aborted  (entry_aborted_reg[in_ptr_reg]),
          .stamp       (stamp_reg),
          .burst_open  (burst_open[slot]),
          .desc_valid  (desc_valid[slot]),
          .desc_addr   (desc_addr[slot*WORD_ADDR_W+:WORD_ADDR_W]),
          .desc_len    (desc_len[slot*4+:4]),
          .desc_bytes  (desc_bytes[slot*`DPL_BYTES_W+:`DPL_BYTES_W]),
          .desc_tag    (desc_tag[slot]),
          .desc_stamp  (desc_stamp[slot*STAMP_W+:STAMP_W]),
          .desc_pop    (grant[slot]),
          .word_valid  (word_valid[slot]),
          .word_data   (word_data[slot*`DPL_BUS_W+:`DPL_BUS_W]),
          .word_pop    (word_pop[slot]),
          .word_count  (word_count[slot*COUNT_W+:COUNT_W])
      );

      assign desc_drop[slot] = entry_aborted_reg[desc_tag[slot]];
    end
  endgenerate

  // Decide which ready bursts may go this cycle
  assign aw_open  = !aw_valid_reg && (outstanding_reg != MAX_OUT);
  assign eligible = desc_valid & {SLOTS{!job_full}} & (desc_drop | {SLOTS{aw_open}});

  // Pick the burst whose first word is oldest. Stamps wrap, so the order can
  // form a cycle after a long stall. The lowest eligible slot then goes.
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      oldest[i] = eligible[i];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (j < i) begin
          if (eligible[j] && !stamp_after(
                  desc_stamp[i*STAMP_W+:STAMP_W], desc_stamp[j*STAMP_W+:STAMP_W]
              )) begin
            oldest[i] = 1'b0;
          end
        end else if (j > i) begin
          if (eligible[j] && stamp_after(
                  desc_stamp[j*STAMP_W+:STAMP_W], desc_stamp[i*STAMP_W+:STAMP_W]
              )) begin
            oldest[i] = 1'b0;
          end
        end
      end
    end
  end

  always @(*) begin
    first = {SLOTS{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) begin
        first = {SLOTS{1'b0}};
        first[i] = 1'b1;
      end
    end
  end

  assign grant = (|oldest) ? oldest : first;

  // True when stamp a was taken after stamp b
  function automatic stamp_after;
    input [STAMP_W-1:0] stamp_a;
    input [STAMP_W-1:0] stamp_b;
    reg [STAMP_W-1:0] diff;
    begin
      diff = stamp_a - stamp_b;
      stamp_after = (diff != {STAMP_W{1'b0}}) && !diff[STAMP_W-1];
    end
  endfunction

  // Select the granted burst
  always @(*) begin
    sel_addr  = {WORD_ADDR_W{1'b0}};
    sel_len   = 4'd0;
    sel_bytes = {`DPL_BYTES_W{1'b0}};
    sel_tag   = 1'b0;
    sel_drop  = 1'b0;
    sel_slot  = 3'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (grant[i]) begin
        sel_addr  = sel_addr | desc_addr[i*WORD_ADDR_W+:WORD_ADDR_W];
        sel_len   = sel_len | desc_len[i*4+:4];
        sel_bytes = sel_bytes | desc_bytes[i*`DPL_BYTES_W+:`DPL_BYTES_W];
        sel_tag   = sel_tag | desc_tag[i];
        sel_drop  = sel_drop | desc_drop[i];
        sel_slot  = sel_slot | i[2:0];
      end
    end
  end

  assign issue      = |grant;
  assign issue_send = issue && !sel_drop;
  assign issue_drop = issue && sel_drop;

  // Count a dropped burst off its frame a cycle later, off the arbiter's path
  always @(posedge aclk) begin
    if (!aresetn) begin
      drop_done_reg <= 1'b0;
      drop_tag_reg  <= 1'b0;
    end else begin
      drop_done_reg <= issue_drop;
      drop_tag_reg  <= sel_tag;
    end
  end

  // Address channel
  assign aw_fire = aw_valid_reg && m_axi_awready;

  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_valid_reg <= 1'b0;
      aw_addr_reg  <= {WORD_ADDR_W{1'b0}};
      aw_len_reg   <= 4'd0;
      aw_tag_reg   <= 1'b0;
    end else if (issue_send) begin
      aw_valid_reg <= 1'b1;
      aw_addr_reg  <= sel_addr;
      aw_len_reg   <= sel_len;
      aw_tag_reg   <= sel_tag;
    end else if (aw_fire) begin
      aw_valid_reg <= 1'b0;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awaddr  = {aw_addr_reg, 5'd0};
  assign m_axi_awlen   = {4'd0, aw_len_reg};
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = WRITE_CACHE;
  assign m_axi_awprot  = 3'd0;

  // Frame tag of every burst in flight. The outstanding limit keeps it from
  // filling, so its full flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(1),
      .DEPTH(MAX_OUTSTANDING)
  ) u_tag_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (aw_fire),
      .push_data(aw_tag_reg),
      .full     (),
      .pop      (b_fire),
      .pop_data (b_tag),
      .empty    (tag_empty),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Response channel, refused only in reset
  assign m_axi_bready = aresetn;
  // Register the response first, which bready high allows, to keep the
  // port's input delay off the frame counters
  always @(posedge aclk) begin
    if (!aresetn) begin
      b_valid_reg <= 1'b0;
      b_error_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid;
      b_error_reg <= (m_axi_bresp == RESP_SLVERR) || (m_axi_bresp == RESP_DECERR);
    end
  end

  assign b_fire = b_valid_reg && !tag_empty;
  assign b_error = b_error_reg;
  assign outstanding_next = outstanding_reg + {{(OUT_W - 1) {1'b0}}, issue_send}
      - {{(OUT_W - 1) {1'b0}}, b_fire};

  always @(posedge aclk) begin
    if (!aresetn) begin
      outstanding_reg <= {OUT_W{1'b0}};
      err_reg         <= 1'b0;
      err_frame_reg   <= {`DPL_FRAME_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_next;
      err_reg         <= b_fire && b_error && !entry_aborted_reg[b_tag];
      if (b_fire && b_error && !entry_aborted_reg[b_tag]) begin
        err_frame_reg <= entry_frame_reg[b_tag];
      end
    end
  end

  // Data channel
  dpl_dma_wr #(
      .SLOTS    (SLOTS),
      .JOB_DEPTH(MAX_OUTSTANDING)
  ) u_wr (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .job_push    (issue),
      .job_slot    (sel_slot),
      .job_len     (sel_len),
      .job_bytes   (sel_bytes),
      .job_drop    (sel_drop),
      .job_full    (job_full),
      .aw_fire     (aw_fire),
      .word_valid  (word_valid),
      .word_data   (word_data),
      .word_pop    (word_pop),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast),
      .idle        (wr_idle)
  );

  // Frame completion, in frame order
  assign done_fire = entry_valid_reg[head_ptr_reg] && entry_ready_reg[head_ptr_reg]
      && entry_ended_reg[head_ptr_reg]
      && (entry_pending_reg[head_ptr_reg] == {PEND_W{1'b0}});

  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_done_reg <= 1'b0;
      done_frame_reg <= {`DPL_FRAME_W{1'b0}};
      done_slot_reg  <= 2'd0;
    end else begin
      frame_done_reg <= done_fire;
      if (done_fire) begin
        done_frame_reg <= entry_frame_reg[head_ptr_reg];
        done_slot_reg  <= entry_ring_reg[head_ptr_reg];
      end
    end
  end

  // Back-pressure towards the front end
  always @(*) begin
    space_ok_next = 1'b1;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (word_count[i*COUNT_W+:COUNT_W] > SPACE_LIMIT) begin
        space_ok_next = 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      space_ok_reg <= 1'b0;
    end else begin
      space_ok_reg <= space_ok_next;
    end
  end

  assign entry_free = !(&entry_valid_reg);
  assign space_ok = space_ok_reg;
  assign frame_done = frame_done_reg;
  assign done_frame = done_frame_reg;
  assign done_slot = done_slot_reg;
  assign err = err_reg;
  assign err_frame = err_frame_reg;
  assign idle = !(|entry_valid_reg) && (outstanding_reg == {OUT_W{1'b0}}) && !aw_valid_reg
      && wr_idle;

endmodule
