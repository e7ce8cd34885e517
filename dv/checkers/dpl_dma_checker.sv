// Write DMA checker

module dpl_dma_checker #(
    parameter SLOTS           = 5,
    parameter MAX_OUTSTANDING = 16,
    parameter OUT_W           = 5,
    parameter TAG_COUNT_W     = 5
) (
    input logic aclk,
    input logic aresetn,

    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,

    input logic             frame_start,
    input logic             entry_free,
    input logic [SLOTS-1:0] s_word_valid,
    input logic [SLOTS-1:0] s_word_eol,
    input logic [SLOTS-1:0] s_word_eof,

    // Internal state
    input logic [      OUT_W-1:0] outstanding,
    input logic                   aw_pending,
    input logic                   b_pending,
    input logic [TAG_COUNT_W-1:0] tag_count,
    input logic                   tag_empty,
    input logic                   loaded,
    input logic                   calc_busy,
    input logic                   wr_started,
    input logic                   wr_drop,
    input logic                   wr_data_ready
);

  // Count transfers on the bus
  int unsigned aw_total;
  int unsigned b_total;
  int unsigned in_flight;
  logic [7:0] len_queue[$];
  logic [7:0] len_head;
  int unsigned len_held;
  int unsigned beat;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign in_flight = aw_total - b_total;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      aw_total <= 0;
      b_total  <= 0;
      beat     <= 0;
      len_queue.delete();
    end else begin
      if (aw_fire) begin
        aw_total <= aw_total + 1;
        len_queue.push_back(m_axi_awlen);
      end
      if (b_fire) begin
        b_total <= b_total + 1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          beat <= 0;
          if (len_queue.size() != 0) begin
            void'(len_queue.pop_front());
          end
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

  always_comb begin
    len_held = len_queue.size();
    len_head = (len_queue.size() != 0) ? len_queue[0] : 8'd0;
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Reset drives no valid once sampled
  assert_reset_quiet :
  assert property (disable iff (1'b0) !aresetn |=> !m_axi_awvalid && !m_axi_wvalid)
  else $error("%m: valid driven after reset");

  // Handshakes hold until accepted
  assert_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else $error("%m: AW dropped or changed before awready");

  assert_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("%m: W dropped or changed before wready");

  // Burst shape
  assert_aw_fixed :
  assert property (m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awaddr[4:0] == 5'd0)
  else $error("%m: AW attributes wrong");

  assert_aw_len :
  assert property (m_axi_awvalid |-> m_axi_awlen < 8'd16)
  else $error("%m: burst longer than 16 beats");

  assert_4k :
  assert property (m_axi_awvalid |-> 13'(m_axi_awaddr[11:0]) + (13'(m_axi_awlen) + 13'd1) * 13'd32
      <= 13'd4096)
  else $error("%m: burst at %h crosses 4 KB", m_axi_awaddr);

  // Write data follows its address
  assert_w_after_aw :
  assert property (m_axi_wvalid && beat == 0 |-> len_held != 0)
  else $error("%m: first W beat before its AW transfer");

  assert_wlast :
  assert property (m_axi_wvalid && len_held != 0 |-> m_axi_wlast == (beat == int'(len_head)))
  else $error("%m: wlast on beat %0d", beat);

  assert_no_gap :
  assert property (wr_started && !wr_drop |-> wr_data_ready)
  else $error("%m: burst data ran out mid-burst");

  // Outstanding bursts
  assert_outstanding_bus :
  assert property (in_flight <= MAX_OUTSTANDING)
  else $error("%m: %0d bursts outstanding", in_flight);

  assert_outstanding_count :
  assert property (outstanding <= OUT_W'(MAX_OUTSTANDING)
      && int'(outstanding) == in_flight + int'(aw_pending) + int'(b_pending))
  else $error("%m: outstanding count %0d, bus shows %0d", outstanding, in_flight);

  assert_b_expected :
  assert property (m_axi_bvalid |-> in_flight != 0)
  else $error("%m: response with no burst outstanding");

  assert_bready :
  assert property (disable iff (1'b0) m_axi_bready == aresetn)
  else $error("%m: bready %0b with aresetn %0b", m_axi_bready, aresetn);

  // Tag queue against the bus
  assert_tag_queue :
  assert property (int'(tag_count) == in_flight + int'(b_pending))
  else $error("%m: tag queue holds %0d, %0d outstanding", tag_count, in_flight);

  assert_tag_present :
  assert property (b_pending |-> !tag_empty)
  else $error("%m: response with an empty tag queue");

  // Frame events
  assert_entry_taken_free :
  assert property (frame_start |-> entry_free)
  else $error("%m: frame started with no free entry");

  assert_frame_start_spacing :
  assert property (frame_start |-> !calc_busy)
  else $error("%m: frame start while the previous base is computed");

  assert_words_loaded :
  assert property (|s_word_valid |-> loaded)
  else $error("%m: word with no frame loaded");

  assert_eof_is_eol :
  assert property ((s_word_valid & s_word_eof & ~s_word_eol) == '0)
  else $error("%m: frame's last word not a line's last word");

endmodule

bind dpl_dma dpl_dma_checker #(
    .SLOTS          (SLOTS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .OUT_W          (OUT_W),
    .TAG_COUNT_W    ($clog2(MAX_OUTSTANDING + 1))
) u_dma_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .frame_start  (frame_start),
    .entry_free   (entry_free),
    .s_word_valid (s_word_valid),
    .s_word_eol   (s_word_eol),
    .s_word_eof   (s_word_eof),
    .outstanding  (outstanding_reg),
    .aw_pending   (aw_valid_reg),
    .b_pending    (b_valid_reg),
    .tag_count    (u_tag_fifo.count),
    .tag_empty    (tag_empty),
    .loaded       (loaded_reg),
    .calc_busy    (capture_reg || sum_low_reg || sum_high_reg),
    .wr_started   (u_wr.started_reg),
    .wr_drop      (u_wr.head_drop),
    .wr_data_ready(u_wr.data_ready)
);
