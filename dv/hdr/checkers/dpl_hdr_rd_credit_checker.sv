// HDR read credit checker

module dpl_hdr_rd_credit_checker #(
    parameter int FIFO_DEPTH      = 256,
    parameter int MAX_OUTSTANDING = 16,
    parameter int COUNT_W         = 9,
    parameter int CREDIT_W        = 10,
    parameter int OUT_W           = 5,
    parameter int X_W             = 13,
    parameter int Y_W             = 14,
    parameter int HALF_W          = 128,
    parameter int SLICE_W         = 16,
    parameter int TALLY_W         = 24
) (
    input logic aclk,
    input logic aresetn,

    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic [7:0] m_axi_arlen,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic       m_axi_rlast,

    input logic [X_W-1:0] act_width,
    input logic [Y_W-1:0] act_height,

    input logic              sof_take,
    input logic              frame_start,
    input logic              frame_restart,
    input logic              state_take,
    input logic              state_pop,
    input logic [HALF_W-1:0] state_data,

    // Internal state
    input logic                ar_valid,
    input logic [         3:0] ar_len,
    input logic [   OUT_W-1:0] outstanding,
    input logic [ COUNT_W-1:0] reserved,
    input logic                r_valid,
    input logic                r_last,
    input logic                push,
    input logic [2*HALF_W-1:0] push_data,
    input logic                pop,
    input logic [ COUNT_W-1:0] fifo_count,
    input logic [CREDIT_W-1:0] credit,
    input logic [         1:0] credit_add
);

  localparam int FLIGHT_W = $clog2(MAX_OUTSTANDING + 2) + 1;
  localparam int WORDS_W = X_W - 2;
  localparam int BEATS_W = X_W - 2;
  localparam int INDEX_W = $clog2(FIFO_DEPTH);
  localparam int ENTRY_W = 2 * SLICE_W;

  logic                ar_fire;
  logic                r_fire;
  logic                take;
  logic [ WORDS_W-1:0] row_words;
  logic [ BEATS_W-1:0] row_beats;
  logic [ TALLY_W-1:0] frame_words;
  logic [         1:0] push_beats;
  logic                word_done;
  logic [ SLICE_W-1:0] expected_slice;
  logic [ ENTRY_W-1:0] head_entry;

  logic                reading_reg;
  logic [FLIGHT_W-1:0] in_flight_reg;
  logic [ TALLY_W-1:0] owed_reg;
  logic [ TALLY_W-1:0] requested_reg;
  logic [ WORDS_W-1:0] arrive_word_reg;
  logic [ TALLY_W-1:0] ready_reg;
  logic [ BEATS_W-1:0] pop_beat_reg;
  logic                pop_high_reg;
  logic [ ENTRY_W-1:0] shadow_reg      [FIFO_DEPTH];
  logic [ INDEX_W-1:0] shadow_head_reg;
  logic [ INDEX_W-1:0] shadow_tail_reg;
  logic [ TALLY_W-1:0] pending_reg;
  logic [ COUNT_W-1:0] singles_reg;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign take = state_take && reading_reg;

  // Row sizes in bus words and in state beats
  assign row_words = WORDS_W'(act_width[X_W-1:3]) + WORDS_W'(act_width[2]);
  assign row_beats = BEATS_W'(act_width[X_W-1:2]);
  assign frame_words = TALLY_W'(row_words) * TALLY_W'(act_height);

  // A row's last word holds a single beat when the row has an odd beat count
  assign push_beats = (arrive_word_reg == row_words - 1'b1 && act_width[2]) ? 2'd1 : 2'd2;

  // A word leaves after its high half, or after its low half at the end of an odd row
  assign word_done = pop_high_reg || pop_beat_reg == row_beats - 1'b1;
  assign head_entry = shadow_reg[shadow_head_reg];
  assign expected_slice = pop_high_reg ? head_entry[SLICE_W+:SLICE_W] : head_entry[0+:SLICE_W];

  // Follow the frame that reads its state
  always_ff @(posedge aclk) begin
    if (!aresetn || sof_take) begin
      reading_reg <= 1'b0;
    end else if (frame_start) begin
      reading_reg <= !frame_restart;
    end
  end

  // Count bursts and words between the address and the data
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_flight_reg <= '0;
      owed_reg      <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + FLIGHT_W'(ar_fire) - FLIGHT_W'(r_fire && m_axi_rlast);
      owed_reg <= owed_reg + (ar_fire ? TALLY_W'(m_axi_arlen) + 1'b1 : '0) - TALLY_W'(r_fire);
    end
  end

  // Count the words requested by the frame
  always_ff @(posedge aclk) begin
    if (!aresetn || sof_take) begin
      requested_reg <= '0;
    end else if (ar_fire) begin
      requested_reg <= requested_reg + TALLY_W'(m_axi_arlen) + 1'b1;
    end
  end

  // Follow the row position of arriving words, and count the beats stored
  // and not yet handed out
  always_ff @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      arrive_word_reg <= '0;
    end else if (push) begin
      arrive_word_reg <= (arrive_word_reg == row_words - 1'b1) ? '0 : arrive_word_reg + 1'b1;
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || sof_take) begin
      ready_reg <= '0;
    end else begin
      ready_reg <= ready_reg + (push ? TALLY_W'(push_beats) : '0) - TALLY_W'(take);
    end
  end

  // Keep a slice of each half of every stored word
  always_ff @(posedge aclk) begin
    if (push) begin
      shadow_reg[shadow_tail_reg] <= {push_data[HALF_W+:SLICE_W], push_data[0+:SLICE_W]};
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      shadow_head_reg <= '0;
      shadow_tail_reg <= '0;
    end else begin
      if (push) begin
        shadow_tail_reg <= (shadow_tail_reg == INDEX_W'(FIFO_DEPTH - 1)) ? '0 : shadow_tail_reg + 1'b1;
      end
      if (state_pop && reading_reg && word_done) begin
        shadow_head_reg <= (shadow_head_reg == INDEX_W'(FIFO_DEPTH - 1)) ? '0 : shadow_head_reg + 1'b1;
      end
    end
  end

  // Follow the row position of the beats used
  always_ff @(posedge aclk) begin
    if (!aresetn || frame_start) begin
      pop_beat_reg <= '0;
      pop_high_reg <= 1'b0;
    end else if (state_pop && reading_reg) begin
      pop_beat_reg <= (pop_beat_reg == row_beats - 1'b1) ? '0 : pop_beat_reg + 1'b1;
      pop_high_reg <= !word_done;
    end
  end

  // Count beats handed out and not yet used, and stored words that hold a
  // single beat
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      pending_reg <= '0;
      singles_reg <= '0;
    end else begin
      pending_reg <= pending_reg + TALLY_W'(take) - TALLY_W'(state_pop && reading_reg);
      singles_reg <= singles_reg + COUNT_W'(push && push_beats == 2'd1)
          - COUNT_W'(state_pop && reading_reg && word_done && !pop_high_reg);
    end
  end

`ifdef FORMAL

  // Immediate forms of the accounting, proved without a bound
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (32'(in_flight_reg) <= MAX_OUTSTANDING);
      assert property (32'(outstanding) <= MAX_OUTSTANDING);
      assert property (32'(outstanding) == 32'(in_flight_reg) + 32'(ar_valid) + 32'(r_valid && r_last));
      assert property (32'(reserved) == 32'(fifo_count) + 32'(r_valid) + 32'(owed_reg)
          + (ar_valid ? 32'(ar_len) + 1 : 0));
      assert property (32'(reserved) <= FIFO_DEPTH);
      assert property (!push || pop || 32'(fifo_count) < FIFO_DEPTH);
      assert property (32'(credit) + 32'(credit_add) == 32'(ready_reg));
      assert property (!take || ready_reg != '0);
      assert property (!m_axi_arvalid || reading_reg);
      assert property (pop == (state_pop && reading_reg && word_done));
      assert property (!pop || fifo_count != '0);
      assert property (2 * 32'(fifo_count) == 32'(ready_reg) + 32'(pending_reg) + 32'(pop_high_reg)
          + 32'(singles_reg));
      cover property (32'(reserved) == FIFO_DEPTH && m_axi_rvalid);
      cover property (32'(in_flight_reg) >= 4);
      cover property (reading_reg && state_pop && pop_high_reg && word_done);
    end
  end

`ifdef FORMAL_BOUNDED

  // Immediate forms that hold the frame's totals and the stored data, which
  // the proof checks to a depth
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (requested_reg <= frame_words);
      assert property (!sof_take || (fifo_count == '0 && reserved == '0 && in_flight_reg == '0
          && ready_reg == '0));
      assert property (!(state_pop && reading_reg) || state_data[SLICE_W-1:0] == expected_slice);
    end
  end

`endif

`else

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Outstanding bursts on the bus and in the unit
  assert_rd_flight_bound :
  assert property (32'(in_flight_reg) <= MAX_OUTSTANDING)
  else $error("%m: %0d read bursts outstanding on the bus", in_flight_reg);

  assert_rd_count_bound :
  assert property (32'(outstanding) <= MAX_OUTSTANDING)
  else $error("%m: unit counts %0d read bursts", outstanding);

  assert_rd_flight_count :
  assert property (32'(outstanding) == 32'(in_flight_reg) + 32'(ar_valid) + 32'(r_valid && r_last))
  else $error("%m: unit counts %0d read bursts, bus shows %0d", outstanding, in_flight_reg);

  // Reserved words against the FIFO and the words still owed
  assert_rd_reserved_count :
  assert property (32'(reserved) == 32'(fifo_count) + 32'(r_valid) + 32'(owed_reg)
      + (ar_valid ? 32'(ar_len) + 1 : 0))
  else $error("%m: %0d words reserved, %0d stored, %0d owed", reserved, fifo_count, owed_reg);

  assert_rd_reserved_bound :
  assert property (32'(reserved) <= FIFO_DEPTH)
  else $error("%m: %0d words reserved in a FIFO of %0d", reserved, FIFO_DEPTH);

  assert_rd_no_overflow :
  assert property (push && !pop |-> 32'(fifo_count) < FIFO_DEPTH)
  else $error("%m: read word pushed into a full FIFO");

  // Credits are the stored beats not yet handed out
  assert_rd_credit_count :
  assert property (32'(credit) + 32'(credit_add) == 32'(ready_reg))
  else $error("%m: %0d credits for %0d stored beats", 32'(credit) + 32'(credit_add), ready_reg);

  assert_rd_take_stored :
  assert property (take |-> ready_reg != '0)
  else $error("%m: beat admitted before its state word arrived");

  // Reads only inside a frame that reads its state
  assert_rd_read_in_frame :
  assert property (m_axi_arvalid |-> reading_reg)
  else $error("%m: read address outside a reading frame");

  assert_rd_frame_words :
  assert property (requested_reg <= frame_words)
  else $error("%m: %0d words requested for a frame of %0d", requested_reg, frame_words);

  // Each word leaves once, after its last beat, in order
  assert_rd_pop_word :
  assert property (pop == (state_pop && reading_reg && word_done))
  else $error("%m: word popped on the wrong beat");

  assert_rd_beats_stored :
  assert property (2 * 32'(fifo_count) == 32'(ready_reg) + 32'(pending_reg) + 32'(pop_high_reg)
      + 32'(singles_reg))
  else
    $error(
        "%m: %0d words stored for %0d credits and %0d beats in use",
        fifo_count,
        ready_reg,
        pending_reg
    );

  assert_rd_pop_stored :
  assert property (pop |-> fifo_count != '0)
  else $error("%m: word popped from an empty FIFO");

  assert_rd_beat_order :
  assert property (state_pop && reading_reg |-> state_data[SLICE_W-1:0] == expected_slice)
  else $error("%m: state beat %0h, expected %0h", state_data[SLICE_W-1:0], expected_slice);

  // Nothing of the previous frame is left at a start of frame
  assert_rd_frame_drained :
  assert property (sof_take |-> fifo_count == '0 && reserved == '0 && in_flight_reg == '0
      && ready_reg == '0)
  else $error("%m: start of frame with %0d words stored and %0d reserved", fifo_count, reserved);

`endif

endmodule

// The proof harnesses bind their own copy with small sizes
`ifndef FORMAL

bind dpl_hdr_rd dpl_hdr_rd_credit_checker #(
    .FIFO_DEPTH     (FIFO_DEPTH),
    .MAX_OUTSTANDING(`DPL_HDR_OUTSTANDING),
    .COUNT_W        (COUNT_W),
    .CREDIT_W       (CREDIT_W),
    .OUT_W          (OUT_W),
    .X_W            (`DPL_HDR_X_W),
    .Y_W            (`DPL_HDR_Y_W),
    .HALF_W         (HALF_W)
) u_rd_credit_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .act_width    (act_width),
    .act_height   (act_height),
    .sof_take     (sof_take),
    .frame_start  (frame_start),
    .frame_restart(frame_restart),
    .state_take   (state_take),
    .state_pop    (state_pop),
    .state_data   (state_data),
    .ar_valid     (ar_valid_reg),
    .ar_len       (ar_len_reg),
    .outstanding  (outstanding_reg),
    .reserved     (reserved_reg),
    .r_valid      (r_valid_reg),
    .r_last       (r_last_reg),
    .push         (push),
    .push_data    (push_data),
    .pop          (pop),
    .fifo_count   (u_fifo.count),
    .credit       (credit_reg),
    .credit_add   (credit_add_reg)
);

`endif
