// HDR state reader checker

`include "dpl_hdr_defs.vh"

module dpl_hdr_rd_checker #(
    parameter int FIFO_DEPTH = `DPL_HDR_RD_FIFO_DEPTH,
    parameter int COUNT_W    = 9,
    parameter int CREDIT_W   = 10,
    parameter int OUT_W      = 5
) (
    input logic aclk,
    input logic aresetn,

    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rlast,

    input logic                             sof_take,
    input logic                             frame_start,
    input logic                             frame_restart,
    input logic                             state_ok,
    input logic                             state_take,
    input logic                             state_pop,
    input logic [`DPL_HDR_STATE_BEAT_W-1:0] state_data,
    input logic                             rd_error,

    // Walker
    input logic       burst_valid,
    input logic [4:0] burst_words,
    input logic       burst_row_end,
    input logic [6:0] page_offset,
    input logic       issue,

    // Accounting and FIFO
    input logic                restart,
    input logic [   OUT_W-1:0] outstanding,
    input logic [ COUNT_W-1:0] reserved,
    input logic [CREDIT_W-1:0] credit,
    input logic [         1:0] credit_add,
    input logic                push,
    input logic                pop,
    input logic                fifo_full,
    input logic                fifo_empty,
    input logic [ COUNT_W-1:0] fifo_count
);

  localparam int MAX_OUTSTANDING = `DPL_HDR_OUTSTANDING;
  localparam int MAX_WORDS = `DPL_HDR_BURST_MAX;

  logic              frame_open_reg;
  logic        [7:0] page_room;
  int unsigned       words_requested;
  int unsigned       words_arrived;

  // Follow the frame between its start and the next start of frame handled
  always_ff @(posedge aclk) begin
    if (!aresetn || sof_take) begin
      frame_open_reg <= 1'b0;
    end else if (frame_start) begin
      frame_open_reg <= 1'b1;
    end
  end

  // Count words between request and arrival
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      words_requested <= 0;
      words_arrived   <= 0;
    end else begin
      if (issue) begin
        words_requested <= words_requested + 32'(burst_words);
      end
      if (push) begin
        words_arrived <= words_arrived + 1;
      end
    end
  end

  // Words left in the 4 KB page from the burst's start
  assign page_room = 8'd128 - {1'b0, page_offset};

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Credits
  assert_take_credit :
  assert property (state_take |-> state_ok)
  else $error("%m: beat admitted without a state credit");

  assert_ok_after_sof :
  assert property ($past(aresetn) && $past(sof_take) |-> !state_ok)
  else $error("%m: state_ok in the cycle after the start of frame");

  assert_ok_restart :
  assert property (frame_open_reg && restart && !$past(
      sof_take
  ) && !$past(
      frame_start
  ) |-> state_ok)
  else $error("%m: state_ok low in a restart frame");

  assert_ok_first :
  assert property ($past(aresetn) && $past(frame_start) |-> state_ok == $past(frame_restart))
  else $error("%m: state_ok %0b after a frame start with restart %0b", state_ok, restart);

  assert_credit_stored :
  assert property (32'(credit) + 32'(credit_add) <= 2 * 32'(fifo_count))
  else $error("%m: %0d beats credited, %0d words stored", credit, fifo_count);

  assert_credit_ok :
  assert property (!restart && state_ok |-> credit != '0)
  else $error("%m: state_ok with no credit");

  // FIFO
  assert_no_overflow :
  assert property (push |-> !fifo_full)
  else $error("%m: read data pushed into a full FIFO");

  assert_pop_stored :
  assert property (state_pop && !restart |-> !fifo_empty)
  else $error("%m: state beat used before its word arrived");

  assert_restart_zero :
  assert property (state_pop && restart |-> state_data == '0)
  else $error("%m: state data in a restart frame");

  assert_restart_quiet :
  assert property (restart |-> !pop && !push && !issue)
  else $error("%m: read traffic in a restart frame");

  assert_reserved :
  assert property (32'(reserved) == 32'(fifo_count) + words_requested - words_arrived
      && 32'(reserved) <= FIFO_DEPTH)
  else
    $error(
        "%m: %0d words reserved, %0d stored, %0d requested and not arrived",
        reserved,
        fifo_count,
        words_requested - words_arrived
    );

  assert_issue_room :
  assert property (issue |-> 32'(reserved) + 32'(burst_words) <= FIFO_DEPTH)
  else $error("%m: burst of %0d words with %0d reserved", burst_words, reserved);

  // Frame boundaries
  assert_frame_drained :
  assert property (sof_take |-> credit == '0 && fifo_empty && outstanding == '0
      && reserved == '0 && !burst_valid)
  else $error("%m: start of frame with reads of the previous frame left");

  // Walker cut
  assert_burst_words :
  assert property (burst_valid |-> burst_words != 5'd0 && 32'(burst_words) <= MAX_WORDS
      && 8'(burst_words) <= page_room)
  else $error("%m: burst of %0d words with %0d left in the page", burst_words, page_room);

  assert_burst_longest :
  assert property (burst_valid && !burst_row_end |-> 32'(burst_words) == MAX_WORDS
      || 8'(burst_words) == page_room)
  else $error("%m: burst of %0d words cut short", burst_words);

  // Outstanding bursts
  assert_outstanding :
  assert property (32'(outstanding) <= MAX_OUTSTANDING)
  else $error("%m: %0d read bursts outstanding", outstanding);

  assert_rd_error :
  assert property (rd_error |-> push)
  else $error("%m: read error without a beat");

  // Cover points
  cover_page_cut :
  cover property (issue && !burst_row_end && 8'(burst_words) == page_room
      && 32'(burst_words) != MAX_WORDS);

  cover_row_cut :
  cover property (issue && burst_row_end && 32'(burst_words) != MAX_WORDS);

  cover_fifo_reserved_full :
  cover property (32'(reserved) == FIFO_DEPTH);

  cover_fifo_room_wait :
  cover property (burst_valid && !m_axi_arvalid && 32'(outstanding) < MAX_OUTSTANDING && !issue);

  cover_outstanding_full :
  cover property (32'(outstanding) == MAX_OUTSTANDING && burst_valid);

  cover_read_error :
  cover property (rd_error);

  cover_credit_wait :
  cover property (frame_open_reg && !restart && !state_ok && !$past(sof_take));

  cover_address_stall :
  cover property (m_axi_arvalid && !m_axi_arready);

  cover_restart_frame :
  cover property (frame_start && frame_restart);

  cover_read_frame :
  cover property (frame_start && !frame_restart);

  cover_last_beat :
  cover property (m_axi_rvalid && m_axi_rlast);

endmodule

bind dpl_hdr_rd dpl_hdr_rd_checker #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .COUNT_W   (COUNT_W),
    .CREDIT_W  (CREDIT_W),
    .OUT_W     (OUT_W)
) u_rd_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rlast  (m_axi_rlast),
    .sof_take     (sof_take),
    .frame_start  (frame_start),
    .frame_restart(frame_restart),
    .state_ok     (state_ok),
    .state_take   (state_take),
    .state_pop    (state_pop),
    .state_data   (state_data),
    .rd_error     (rd_error),
    .burst_valid  (burst_valid),
    .burst_words  (burst_words),
    .burst_row_end(u_burst.burst_row_end),
    .page_offset  (burst_addr[6:0]),
    .issue        (issue),
    .restart      (restart_reg),
    .outstanding  (outstanding_reg),
    .reserved     (reserved_reg),
    .credit       (credit_reg),
    .credit_add   (credit_add_reg),
    .push         (push),
    .pop          (pop),
    .fifo_full    (u_fifo.full),
    .fifo_empty   (u_fifo.empty),
    .fifo_count   (u_fifo.count)
);
