// Write DMA outstanding-burst checker

module dpl_dma_flight_checker #(
    parameter MAX_OUTSTANDING = 16,
    parameter OUT_W           = 5,
    parameter TAG_COUNT_W     = 5,
    parameter TAG_W           = 2,
    parameter ENTRIES         = 2,
    parameter PEND_W          = 6
) (
    input logic aclk,
    input logic aresetn,

    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic [7:0] m_axi_awlen,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_wlast,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,

    // Frame tags: the low bits of the frame number, and the tag the source
    // placed in the low bits of every word
    input logic             frame_start,
    input logic [TAG_W-1:0] start_tag,
    input logic             frame_done,
    input logic [TAG_W-1:0] done_tag,
    input logic [TAG_W-1:0] w_tag,

    // Internal state
    input logic [      OUT_W-1:0] outstanding,
    input logic                   aw_pending,
    input logic                   b_pending,
    input logic [TAG_COUNT_W-1:0] tag_count,
    input logic                   draining,

    // Burst counts of the frame entries, with what changes them
    input logic [ENTRIES*PEND_W-1:0] entry_pending,
    input logic                      in_entry,
    input logic [               2:0] opened,
    input logic                      answer,
    input logic                      answer_entry,
    input logic                      drop,
    input logic                      drop_entry
);

  localparam COUNT_W = $clog2(MAX_OUTSTANDING + 1) + 1;
  localparam TAGS = 1 << TAG_W;
  localparam QUEUE_W = $clog2(MAX_OUTSTANDING + 1);

  // An owed burst waits a cycle for its credit and one for the output
  // register. Dropped bursts ahead of it are drained at a word a cycle
  // and are not counted.
  localparam STALL_LIMIT = 3;
  localparam STALL_W = $clog2(STALL_LIMIT + 1);

  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               w_first;
  logic [COUNT_W-1:0] in_flight_reg;
  logic [COUNT_W-1:0] started_reg;
  logic               mid_burst_reg;
  logic [  TAG_W-1:0] burst_tag_reg;
  logic [   TAGS-1:0] open_reg;
  logic [COUNT_W-1:0] frame_count_reg [TAGS];
  logic [  TAG_W-1:0] queue_reg       [MAX_OUTSTANDING + 1];
  logic [QUEUE_W-1:0] queue_head_reg;
  logic [QUEUE_W-1:0] queue_tail_reg;
  logic [  TAG_W-1:0] head_tag;
  logic               head_known;
  logic [COUNT_W-1:0] done_count;
  logic               w_last_fire;
  logic [COUNT_W-1:0] owed_reg;
  logic [        7:0] length_reg      [MAX_OUTSTANDING + 1];
  logic [QUEUE_W-1:0] length_head_reg;
  logic [        7:0] length_head;
  logic [QUEUE_W-1:0] length_tail_reg;
  logic [        7:0] beat_reg;
  logic [STALL_W-1:0] stall_reg;
  logic [       31:0] pending_floor   [ENTRIES];
  logic [       31:0] pending_taken   [ENTRIES];

  assign aw_fire    = m_axi_awvalid && m_axi_awready;
  assign w_fire     = m_axi_wvalid && m_axi_wready;
  assign b_fire     = m_axi_bvalid && m_axi_bready;
  assign w_first    = w_fire && !mid_burst_reg;
  assign head_tag   = queue_reg[queue_head_reg];
  assign head_known = started_reg != '0;
  assign done_count = frame_count_reg[done_tag];

  // Queue the length of every accepted burst until its last W beat
  assign w_last_fire = w_fire && m_axi_wlast;
  assign length_head = length_reg[length_head_reg];

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      owed_reg        <= '0;
      length_head_reg <= '0;
      length_tail_reg <= '0;
      beat_reg        <= '0;
    end else begin
      owed_reg <= owed_reg + COUNT_W'(aw_fire) - COUNT_W'(w_last_fire);
      if (aw_fire) begin
        length_reg[length_tail_reg] <= m_axi_awlen;
        length_tail_reg <= (length_tail_reg == QUEUE_W'(MAX_OUTSTANDING)) ? '0 : length_tail_reg + 1'b1;
      end
      if (w_last_fire) begin
        length_head_reg <= (length_head_reg == QUEUE_W'(MAX_OUTSTANDING)) ? '0 : length_head_reg + 1'b1;
      end
      if (w_fire) begin
        beat_reg <= m_axi_wlast ? '0 : beat_reg + 1'b1;
      end
    end
  end

  // Count the cycles that an owed burst waits with the data channel idle
  always_ff @(posedge aclk) begin
    if (!aresetn || m_axi_wvalid || owed_reg == '0 || draining) begin
      stall_reg <= '0;
    end else if (stall_reg != STALL_W'(STALL_LIMIT)) begin
      stall_reg <= stall_reg + 1'b1;
    end
  end

  // Add up what may leave each entry's burst count this cycle
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      pending_floor[entry] = 32'(entry_pending[entry*PEND_W+:PEND_W])
          + ((in_entry == entry[0]) ? 32'(opened) : 32'd0);
      pending_taken[entry] = 32'(answer && answer_entry == entry[0])
          + 32'(drop && drop_entry == entry[0]);
    end
  end

  // Count bursts between AW and B, and those whose data has begun
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_flight_reg <= '0;
      started_reg   <= '0;
      mid_burst_reg <= 1'b0;
      burst_tag_reg <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      started_reg   <= started_reg + COUNT_W'(w_first) - COUNT_W'(b_fire && head_known);
      if (w_fire) begin
        mid_burst_reg <= !m_axi_wlast;
      end
      if (w_first) begin
        burst_tag_reg <= w_tag;
      end
    end
  end

  // Keep each started burst's frame tag in response order
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      queue_head_reg <= '0;
      queue_tail_reg <= '0;
    end else begin
      if (w_first) begin
        queue_reg[queue_tail_reg] <= w_tag;
        queue_tail_reg <= (queue_tail_reg == QUEUE_W'(MAX_OUTSTANDING)) ? '0 : queue_tail_reg + 1'b1;
      end
      if (b_fire && head_known) begin
        queue_head_reg <= (queue_head_reg == QUEUE_W'(MAX_OUTSTANDING)) ? '0 : queue_head_reg + 1'b1;
      end
    end
  end

  // Count started bursts per frame tag, and which frames are open
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      open_reg <= '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        frame_count_reg[tag] <= '0;
      end
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        frame_count_reg[tag] <= frame_count_reg[tag]
            + COUNT_W'(w_first && w_tag == TAG_W'(tag))
            - COUNT_W'(b_fire && head_known && head_tag == TAG_W'(tag));
        if (frame_start && start_tag == TAG_W'(tag)) begin
          open_reg[tag] <= 1'b1;
        end else if (frame_done && done_tag == TAG_W'(tag)) begin
          open_reg[tag] <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL

  // Note a response for the cover of a frame done after its bursts
  logic answered_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      answered_reg <= 1'b0;
    end else if (b_fire) begin
      answered_reg <= 1'b1;
    end
  end

  // Immediate forms of the burst accounting, proved without a bound
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (in_flight_reg <= COUNT_W'(MAX_OUTSTANDING));
      assert property (!b_fire || in_flight_reg != '0);
      assert property (!b_fire || (outstanding != '0 && tag_count != '0));
      assert property (32'(outstanding) == 32'(in_flight_reg) + 32'(aw_pending) + 32'(b_pending));
      assert property (32'(tag_count) == 32'(in_flight_reg) + 32'(b_pending));
      assert property (started_reg <= in_flight_reg);
      assert property (!m_axi_wvalid || owed_reg != '0);
      assert property (owed_reg <= in_flight_reg);
      cover property (in_flight_reg == COUNT_W'(MAX_OUTSTANDING));
      cover property (b_fire && in_flight_reg == COUNT_W'(MAX_OUTSTANDING));
      cover property (frame_done && answered_reg);
      cover property (w_last_fire && beat_reg != '0);
      cover property (pending_taken[0] != '0 && pending_floor[0] == pending_taken[0]);
    end
  end

`ifdef FORMAL_BOUNDED

  // Immediate forms that hold the contents of the queues against each
  // other, which the proof checks to a depth
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!m_axi_wvalid || m_axi_wlast == (beat_reg == length_head));
      assert property (stall_reg != STALL_W'(STALL_LIMIT));
      assert property (pending_floor[0] >= pending_taken[0]);
      assert property (pending_floor[1] >= pending_taken[1]);
      assert property (!w_first || open_reg[w_tag]);
      assert property (!w_fire || w_first || w_tag == burst_tag_reg);
      assert property (!frame_done || (open_reg[done_tag] && done_count == '0));
    end
  end

`endif

`else

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Bus-side count of outstanding bursts
  assert_flight_bound :
  assert property (in_flight_reg <= COUNT_W'(MAX_OUTSTANDING))
  else $error("%m: %0d bursts outstanding", in_flight_reg);

  assert_response_owed :
  assert property (b_fire |-> in_flight_reg != '0)
  else $error("%m: response accepted with no burst outstanding");

  // The unit's own count against the bus
  assert_count_nonzero :
  assert property (b_fire |-> outstanding != '0 && tag_count != '0)
  else $error("%m: response accepted while the unit counts none outstanding");

  assert_count_match :
  assert property (32'(outstanding) == 32'(in_flight_reg) + 32'(aw_pending) + 32'(b_pending))
  else $error("%m: unit counts %0d outstanding, bus shows %0d", outstanding, in_flight_reg);

  assert_tag_match :
  assert property (32'(tag_count) == 32'(in_flight_reg) + 32'(b_pending))
  else $error("%m: tag queue holds %0d, bus shows %0d", tag_count, in_flight_reg);

  assert_started_bound :
  assert property (started_reg <= in_flight_reg)
  else $error("%m: more bursts with data than bursts outstanding");

  // Bursts against their frames
  assert_burst_frame_open :
  assert property (w_first |-> open_reg[w_tag])
  else $error("%m: burst of frame tag %0d after that frame was done", w_tag);

  assert_burst_one_frame :
  assert property (w_fire && !w_first |-> w_tag == burst_tag_reg)
  else $error("%m: burst carries words of two frames");

  assert_done_clear :
  assert property (frame_done |-> open_reg[done_tag] && done_count == '0)
  else $error("%m: frame tag %0d done with %0d of its bursts outstanding", done_tag, done_count);

  // Write data against its address
  assert_w_owed :
  assert property (m_axi_wvalid |-> owed_reg != '0)
  else $error("%m: W beat with no accepted burst waiting for data");

  assert_w_last :
  assert property (m_axi_wvalid |-> m_axi_wlast == (beat_reg == length_head))
  else $error("%m: wlast %0d on beat %0d, burst length field %0d", m_axi_wlast, beat_reg,
                length_head);

  assert_owed_bound :
  assert property (owed_reg <= in_flight_reg)
  else $error("%m: %0d bursts owe data, %0d outstanding", owed_reg, in_flight_reg);

  assert_w_progress :
  assert property (stall_reg != STALL_W'(STALL_LIMIT))
  else $error("%m: data channel idle for %0d cycles with a burst owed", stall_reg);

  // Per-entry burst counts never wrap below zero
  assert_entry0_count :
  assert property (pending_floor[0] >= pending_taken[0])
  else $error("%m: burst count of entry 0 underflows");

  assert_entry1_count :
  assert property (pending_floor[1] >= pending_taken[1])
  else $error("%m: burst count of entry 1 underflows");

`endif

endmodule
