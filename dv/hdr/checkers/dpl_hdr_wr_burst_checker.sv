// HDR write burst checker

module dpl_hdr_wr_burst_checker #(
    parameter int MAX_OUTSTANDING = 16,
    parameter int DEPTH           = 64,
    parameter int COUNT_W         = 7,
    parameter int OUT_W           = 5,
    parameter int X_W             = 13,
    parameter int Y_W             = 14,
    parameter int TALLY_W         = 24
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

    input logic [X_W-1:0] act_width,
    input logic [Y_W-1:0] act_height,
    input logic           frame_start,
    input logic           wr_frame_done,

    // Internal state
    input logic               aw_valid,
    input logic [  OUT_W-1:0] outstanding,
    input logic               b_valid,
    input logic               issue,
    input logic [        4:0] burst_words,
    input logic               push,
    input logic               go,
    input logic [COUNT_W-1:0] fifo_count,
    input logic [COUNT_W-1:0] ready_words,
    input logic [  OUT_W-1:0] job_count,
    input logic [  OUT_W-1:0] aw_credit,
    input logic               started,
    input logic               last_issued,
    input logic               walker_busy,
    input logic               main_valid,
    input logic               main_last,
    input logic               skid_valid,
    input logic               skid_last
);

  localparam int FLIGHT_W = $clog2(MAX_OUTSTANDING + 2) + 1;
  localparam int QUEUE = MAX_OUTSTANDING + 1;
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam int WORDS_W = X_W - 2;

  logic                aw_fire;
  logic                w_fire;
  logic                w_last_fire;
  logic                b_fire;
  logic [ WORDS_W-1:0] row_words;
  logic [ TALLY_W-1:0] frame_words;
  logic [         7:0] head_length;

  logic [FLIGHT_W-1:0] in_flight_reg;
  logic [FLIGHT_W-1:0] owed_reg;
  logic [         7:0] length_reg     [QUEUE];
  logic [ QUEUE_W-1:0] head_reg;
  logic [ QUEUE_W-1:0] tail_reg;
  logic [         7:0] beat_reg;
  logic                frame_open_reg;
  logic [ TALLY_W-1:0] sent_reg;
  logic [ COUNT_W-1:0] issued_reg;
  logic [         1:0] lasts_held;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign w_last_fire = w_fire && m_axi_wlast;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign row_words = WORDS_W'(act_width[X_W-1:3]) + WORDS_W'(act_width[2]);
  assign frame_words = TALLY_W'(row_words) * TALLY_W'(act_height);
  assign head_length = length_reg[head_reg];

  // Last words of bursts waiting in the output slice
  assign lasts_held = 2'(main_valid && main_last) + 2'(skid_valid && skid_last);

  // Count bursts from address to response, and those still owing data
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_flight_reg <= '0;
      owed_reg      <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + FLIGHT_W'(aw_fire) - FLIGHT_W'(b_fire);
      owed_reg      <= owed_reg + FLIGHT_W'(aw_fire) - FLIGHT_W'(w_last_fire);
    end
  end

  // Queue the length of every accepted burst until its last data beat
  always_ff @(posedge aclk) begin
    if (aw_fire) begin
      length_reg[tail_reg] <= m_axi_awlen;
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      head_reg <= '0;
      tail_reg <= '0;
      beat_reg <= '0;
    end else begin
      if (aw_fire) begin
        tail_reg <= (tail_reg == QUEUE_W'(QUEUE - 1)) ? '0 : tail_reg + 1'b1;
      end
      if (w_last_fire) begin
        head_reg <= (head_reg == QUEUE_W'(QUEUE - 1)) ? '0 : head_reg + 1'b1;
      end
      if (w_fire) begin
        beat_reg <= m_axi_wlast ? '0 : beat_reg + 1'b1;
      end
    end
  end

  // Follow the frame from its start to its done pulse, and count its data beats
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      frame_open_reg <= 1'b0;
    end else if (frame_start) begin
      frame_open_reg <= 1'b1;
    end else if (wr_frame_done) begin
      frame_open_reg <= 1'b0;
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      sent_reg <= '0;
    end else if (w_fire) begin
      sent_reg <= sent_reg + 1'b1;
    end
  end

  // Count words that belong to issued bursts and are still in the FIFO
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      issued_reg <= '0;
    end else begin
      issued_reg <= issued_reg + (issue ? COUNT_W'(burst_words) : '0) - COUNT_W'(go);
    end
  end

`ifdef FORMAL

  // Immediate forms of the burst accounting, proved without a bound
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (32'(in_flight_reg) <= MAX_OUTSTANDING);
      assert property (32'(outstanding) <= MAX_OUTSTANDING);
      assert property (32'(outstanding) == 32'(in_flight_reg) + 32'(aw_valid) + 32'(b_valid));
      assert property (owed_reg <= in_flight_reg);
      assert property (!m_axi_wvalid || owed_reg != '0);
      assert property (!b_fire || in_flight_reg != '0);
      assert property (!m_axi_awvalid || frame_open_reg);
      assert property (!wr_frame_done || (frame_open_reg && in_flight_reg == '0 && !aw_valid));
      assert property (32'(job_count) == 32'(aw_valid) + 32'(aw_credit) + 32'(started));
      assert property (32'(owed_reg) == 32'(aw_credit) + 32'(started) + 32'(lasts_held));
      assert property (!skid_valid || main_valid);
      assert property (!main_valid || started || lasts_held != '0);
      assert property (!skid_valid || skid_last || started);
      assert property (!(main_valid && !main_last && !skid_valid) || started);
      assert property (!walker_busy || (frame_open_reg && !last_issued));
      assert property (!aw_valid || frame_open_reg);
      assert property (!last_issued || frame_open_reg);
      cover property (32'(in_flight_reg) >= 4);
      cover property (wr_frame_done && sent_reg > TALLY_W'(2));
    end
  end

`ifdef FORMAL_BOUNDED

  // Immediate forms that hold the queued lengths, the words ready, the space
  // rule and the frame total, which the proof checks to a depth
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!m_axi_wvalid || m_axi_wlast == (beat_reg == head_length));
      assert property (32'(ready_words) + 32'(issued_reg) == 32'(fifo_count));
      assert property (!push || go || 32'(fifo_count) < DEPTH);
      assert property (!wr_frame_done || (owed_reg == '0 && sent_reg == frame_words));
    end
  end

`endif

`else

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Outstanding bursts on the bus and in the unit
  assert_wr_flight_bound :
  assert property (32'(in_flight_reg) <= MAX_OUTSTANDING)
  else $error("%m: %0d write bursts outstanding on the bus", in_flight_reg);

  assert_wr_count_bound :
  assert property (32'(outstanding) <= MAX_OUTSTANDING)
  else $error("%m: unit counts %0d write bursts", outstanding);

  assert_wr_flight_count :
  assert property (32'(outstanding) == 32'(in_flight_reg) + 32'(aw_valid) + 32'(b_valid))
  else $error("%m: unit counts %0d write bursts, bus shows %0d", outstanding, in_flight_reg);

  assert_wr_response_owed :
  assert property (b_fire |-> in_flight_reg != '0)
  else $error("%m: write response with no burst outstanding");

  // Data beats against their address transfers
  assert_wr_data_after_address :
  assert property (m_axi_wvalid |-> owed_reg != '0)
  else $error("%m: write data beat before its address transfer");

  assert_wr_owed_bound :
  assert property (owed_reg <= in_flight_reg)
  else $error("%m: %0d bursts owe data, %0d outstanding", owed_reg, in_flight_reg);

  assert_wr_last :
  assert property (m_axi_wvalid |-> m_axi_wlast == (beat_reg == head_length))
  else
    $error(
        "%m: wlast %0b on beat %0d of a burst with awlen %0d", m_axi_wlast, beat_reg, head_length
    );

  // Bursts queued for data against their address transfers and the slice
  assert_wr_job_count :
  assert property (32'(job_count) == 32'(aw_valid) + 32'(aw_credit) + 32'(started))
  else $error("%m: %0d bursts queued for data", job_count);

  assert_wr_owed_count :
  assert property (32'(owed_reg) == 32'(aw_credit) + 32'(started) + 32'(lasts_held))
  else
    $error(
        "%m: %0d bursts owe data on the bus, unit holds %0d",
        owed_reg,
        32'(aw_credit) + 32'(started) + 32'(lasts_held)
    );

  assert_wr_slice_order :
  assert property (skid_valid |-> main_valid)
  else $error("%m: output slice holds a word behind an empty head");

  assert_wr_slice_owed :
  assert property (main_valid |-> started || lasts_held != '0)
  else $error("%m: word in the output slice with its burst closed");

  assert_wr_slice_open :
  assert property ((skid_valid && !skid_last) || (main_valid && !main_last && !skid_valid) |-> started)
  else $error("%m: youngest word in the output slice ends no burst, yet none is open");

  // Walker and issue only inside an open frame before its last burst
  assert_wr_walker_in_frame :
  assert property (walker_busy |-> frame_open_reg && !last_issued)
  else $error("%m: burst walked or issued outside its frame");

  assert_wr_last_in_frame :
  assert property (last_issued || aw_valid |-> frame_open_reg)
  else $error("%m: last burst marked outside a frame");

  // Words ready for a burst against the FIFO
  assert_wr_ready_words :
  assert property (32'(ready_words) + 32'(issued_reg) == 32'(fifo_count))
  else
    $error("%m: %0d words ready and %0d issued, %0d stored", ready_words, issued_reg, fifo_count);

  assert_wr_no_overflow :
  assert property (push && !go |-> 32'(fifo_count) < DEPTH)
  else $error("%m: state word pushed into a full FIFO");

  // Frame closing
  assert_wr_address_in_frame :
  assert property (m_axi_awvalid |-> frame_open_reg)
  else $error("%m: write address after the frame was done");

  assert_wr_done_answered :
  assert property (wr_frame_done |-> frame_open_reg && in_flight_reg == '0 && !aw_valid
      && owed_reg == '0)
  else $error("%m: frame done with %0d write bursts outstanding", in_flight_reg);

  assert_wr_done_words :
  assert property (wr_frame_done |-> sent_reg == frame_words)
  else $error("%m: frame done after %0d of its %0d words", sent_reg, frame_words);

`endif

endmodule

// The proof harnesses bind their own copy with small sizes
`ifndef FORMAL

bind dpl_hdr_wr dpl_hdr_wr_burst_checker #(
    .MAX_OUTSTANDING(`DPL_HDR_OUTSTANDING),
    .DEPTH          (DEPTH),
    .COUNT_W        (COUNT_W),
    .OUT_W          (OUT_W),
    .X_W            (`DPL_HDR_X_W),
    .Y_W            (`DPL_HDR_Y_W)
) u_wr_burst_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .act_width    (act_width),
    .act_height   (act_height),
    .frame_start  (frame_start),
    .wr_frame_done(wr_frame_done),
    .aw_valid     (aw_valid_reg),
    .outstanding  (outstanding_reg),
    .b_valid      (b_valid_reg),
    .issue        (issue),
    .burst_words  (burst_words),
    .push         (push),
    .go           (go),
    .fifo_count   (fifo_count),
    .ready_words  (ready_words_reg),
    .job_count    (u_job_fifo.count),
    .aw_credit    (aw_credit_reg),
    .started      (started_reg),
    .last_issued  (last_issued_reg),
    .walker_busy  (u_burst.load_reg || u_burst.active_reg || burst_valid),
    .main_valid   (u_out.main_valid_reg),
    .main_last    (u_out.main_data_reg[OUT_DATA_W-1]),
    .skid_valid   (u_out.skid_valid_reg),
    .skid_last    (u_out.skid_data_reg[OUT_DATA_W-1])
);

`endif
