// HDR state writer checker

`include "dpl_hdr_defs.vh"

module dpl_hdr_wr_checker #(
    parameter int IN_FLIGHT = 20,
    parameter int DEPTH     = 64,
    parameter int COUNT_W   = 7,
    parameter int OUT_W     = 5
) (
    input logic aclk,
    input logic aresetn,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [1:0] m_axi_bresp,

    input logic frame_start,
    input logic s_valid,
    input logic s_eol,
    input logic s_eof,

    input logic wr_space_ok,
    input logic wr_frame_done,
    input logic wr_error,

    // Walker
    input logic       burst_valid,
    input logic [4:0] burst_words,
    input logic       burst_row_end,
    input logic       burst_half,
    input logic       burst_frame_end,
    input logic [6:0] page_offset,
    input logic       issue,

    // Packer, FIFO and data channel
    input logic               hold_valid,
    input logic               push,
    input logic               go,
    input logic               start,
    input logic               fifo_full,
    input logic               fifo_empty,
    input logic [COUNT_W-1:0] fifo_count,
    input logic [COUNT_W-1:0] ready_words,
    input logic [  OUT_W-1:0] outstanding,
    input logic [  OUT_W-1:0] aw_credit,
    input logic               job_empty,
    input logic               started
);

  localparam int MAX_OUTSTANDING = `DPL_HDR_OUTSTANDING;
  localparam int MAX_WORDS = `DPL_HDR_BURST_MAX;
  localparam int AGE_W = 8;
  localparam logic [AGE_W-1:0] AGE_LIMIT = '1;

  logic                    frame_open_reg;
  logic        [      7:0] page_room;
  logic                    eof_seen_reg;
  logic        [AGE_W-1:0] ok_age_reg;
  int unsigned             words_claimed;
  int                      free_beats;

  assign free_beats = 2 * (DEPTH - int'(fifo_count)) - int'(hold_valid);

  // Follow the frame from its start to its last response
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      frame_open_reg <= 1'b0;
      eof_seen_reg   <= 1'b0;
    end else if (frame_start) begin
      frame_open_reg <= 1'b1;
      eof_seen_reg   <= 1'b0;
    end else begin
      if (wr_frame_done) begin
        frame_open_reg <= 1'b0;
      end
      if (s_valid && s_eof) begin
        eof_seen_reg <= 1'b1;
      end
    end
  end

  // Count words claimed by bursts and not yet sent
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      words_claimed <= 0;
    end else begin
      words_claimed <= words_claimed + (issue ? 32'(burst_words) : 0) - 32'(go);
    end
  end

  // Count cycles since wr_space_ok was last high
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      ok_age_reg <= AGE_LIMIT;
    end else if (wr_space_ok) begin
      ok_age_reg <= 8'd1;
    end else if (ok_age_reg != AGE_LIMIT) begin
      ok_age_reg <= ok_age_reg + 1'b1;
    end
  end

  // Words left in the 4 KB page from the burst's start
  assign page_room = 8'd128 - {1'b0, page_offset};

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Room for the beats in flight
  assert_space_rule :
  assert property ($past(aresetn) |-> wr_space_ok == ($past(free_beats) >= IN_FLIGHT + 2))
  else
    $error(
        "%m: wr_space_ok %0b with %0d beats free a cycle earlier", wr_space_ok, $past(free_beats)
    );

  assert_input_admitted :
  assert property (s_valid |-> wr_space_ok || 32'(ok_age_reg) <= IN_FLIGHT + 1)
  else $error("%m: state beat %0d cycles after wr_space_ok", ok_age_reg);

  assert_no_overflow :
  assert property (push |-> !fifo_full)
  else $error("%m: word pushed into a full FIFO");

  // Packing
  assert_push_rule :
  assert property (push == (s_valid && (hold_valid || s_eol)))
  else $error("%m: word pushed out of turn");

  assert_eof_is_eol :
  assert property (s_valid && s_eof |-> s_eol)
  else $error("%m: frame's last beat not a row's last beat");

  // Burst issue
  assert_ready_words :
  assert property (int'(ready_words) + int'(words_claimed) == int'(fifo_count))
  else
    $error(
        "%m: %0d words ready and %0d claimed, %0d stored", ready_words, words_claimed, fifo_count
    );

  assert_issue_data :
  assert property (issue |-> 32'(ready_words) >= 32'(burst_words))
  else $error("%m: burst of %0d words with %0d words stored", burst_words, ready_words);

  assert_go_claimed :
  assert property (go |-> words_claimed != 0 && !fifo_empty)
  else $error("%m: word sent with no burst to carry it");

  assert_start_after_aw :
  assert property (start |-> aw_credit != '0)
  else $error("%m: burst data started before its address transfer");

  assert_jobs :
  assert property (job_empty |-> !started)
  else $error("%m: data channel inside a burst with no burst queued");

  assert_outstanding :
  assert property (32'(outstanding) <= MAX_OUTSTANDING)
  else $error("%m: %0d write bursts outstanding", outstanding);

  assert_credit_bound :
  assert property (aw_credit <= outstanding)
  else
    $error("%m: %0d address transfers waiting with %0d bursts outstanding", aw_credit, outstanding);

  // Walker cut
  assert_burst_words :
  assert property (burst_valid |-> burst_words != 5'd0 && 32'(burst_words) <= MAX_WORDS
      && 8'(burst_words) <= page_room)
  else $error("%m: burst of %0d words with %0d left in the page", burst_words, page_room);

  assert_burst_longest :
  assert property (burst_valid && !burst_row_end |-> 32'(burst_words) == MAX_WORDS
      || 8'(burst_words) == page_room)
  else $error("%m: burst of %0d words cut short", burst_words);

  assert_half_at_row_end :
  assert property (burst_valid && burst_half |-> burst_row_end)
  else $error("%m: half word inside a row");

  // Frame boundaries
  assert_frame_idle :
  assert property (frame_start |-> !frame_open_reg && outstanding == '0 && fifo_empty
      && !hold_valid && ready_words == '0 && !m_axi_awvalid && !m_axi_wvalid)
  else $error("%m: frame start with writes of the previous frame left");

  assert_done_once :
  assert property (wr_frame_done |-> frame_open_reg && eof_seen_reg && !burst_valid)
  else $error("%m: frame done outside a frame or before its last beat");

  assert_done_drained :
  assert property (wr_frame_done |=> outstanding == '0 && fifo_empty && !m_axi_wvalid
      && !m_axi_awvalid)
  else $error("%m: frame done with writes left");

  assert_error_response :
  assert property (wr_error |-> $past(
      m_axi_bvalid && m_axi_bready && m_axi_bresp inside {2'b10, 2'b11}
  ))
  else $error("%m: write error without an error response");

  // Cover points
  cover_page_cut :
  cover property (issue && !burst_row_end && 8'(burst_words) == page_room
      && 32'(burst_words) != MAX_WORDS);

  cover_row_cut :
  cover property (issue && burst_row_end && 32'(burst_words) != MAX_WORDS);

  cover_half_burst :
  cover property (issue && burst_half);

  cover_frame_end :
  cover property (issue && burst_frame_end);

  cover_fifo_high :
  cover property (!wr_space_ok && s_valid);

  cover_outstanding_full :
  cover property (32'(outstanding) == MAX_OUTSTANDING && burst_valid);

  cover_data_stall :
  cover property (m_axi_wvalid && !m_axi_wready && m_axi_wlast);

  cover_address_stall :
  cover property (m_axi_awvalid && !m_axi_awready);

  cover_write_error :
  cover property (wr_error);

endmodule

bind dpl_hdr_wr dpl_hdr_wr_checker #(
    .IN_FLIGHT(IN_FLIGHT),
    .DEPTH    (DEPTH),
    .COUNT_W  (COUNT_W),
    .OUT_W    (OUT_W)
) u_wr_checker (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bresp    (m_axi_bresp),
    .frame_start    (frame_start),
    .s_valid        (s_valid),
    .s_eol          (s_eol),
    .s_eof          (s_eof),
    .wr_space_ok    (wr_space_ok),
    .wr_frame_done  (wr_frame_done),
    .wr_error       (wr_error),
    .burst_valid    (burst_valid),
    .burst_words    (burst_words),
    .burst_row_end  (u_burst.burst_row_end),
    .burst_half     (burst_half),
    .burst_frame_end(burst_frame_end),
    .page_offset    (burst_addr[6:0]),
    .issue          (issue),
    .hold_valid     (hold_valid_reg),
    .push           (push),
    .go             (go),
    .start          (start),
    .fifo_full      (u_fifo.full),
    .fifo_empty     (fifo_empty),
    .fifo_count     (fifo_count),
    .ready_words    (ready_words_reg),
    .outstanding    (outstanding_reg),
    .aw_credit      (aw_credit_reg),
    .job_empty      (job_empty),
    .started        (started_reg)
);
