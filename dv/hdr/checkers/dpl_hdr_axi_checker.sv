// State memory master checker

`include "dpl_hdr_defs.vh"

module dpl_hdr_axi_checker #(
    parameter int MAX_OUTSTANDING = `DPL_HDR_OUTSTANDING,
    parameter int MAX_WORDS       = `DPL_HDR_BURST_MAX
) (
    input logic aclk,
    input logic aresetn,

    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [`DPL_HDR_ADDR_W-1:0] m_axi_araddr,
    input logic [                7:0] m_axi_arlen,
    input logic [                2:0] m_axi_arsize,
    input logic [                1:0] m_axi_arburst,
    input logic [                3:0] m_axi_arcache,
    input logic [                2:0] m_axi_arprot,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic [                1:0] m_axi_rresp,
    input logic                       m_axi_rlast,

    input logic                          m_axi_awvalid,
    input logic                          m_axi_awready,
    input logic [   `DPL_HDR_ADDR_W-1:0] m_axi_awaddr,
    input logic [                   7:0] m_axi_awlen,
    input logic [                   2:0] m_axi_awsize,
    input logic [                   1:0] m_axi_awburst,
    input logic [                   3:0] m_axi_awcache,
    input logic [                   2:0] m_axi_awprot,
    input logic                          m_axi_wvalid,
    input logic                          m_axi_wready,
    input logic [    `DPL_HDR_BUS_W-1:0] m_axi_wdata,
    input logic [`DPL_HDR_BUS_BYTES-1:0] m_axi_wstrb,
    input logic                          m_axi_wlast,
    input logic                          m_axi_bvalid,
    input logic                          m_axi_bready,
    input logic [                   1:0] m_axi_bresp
);

  localparam int HALF_W = `DPL_HDR_BUS_W / 2;
  localparam logic [`DPL_HDR_BUS_BYTES-1:0] STRB_FULL = '1;
  localparam logic [`DPL_HDR_BUS_BYTES-1:0] STRB_HALF = {
    {(`DPL_HDR_BUS_BYTES / 2) {1'b0}}, {(`DPL_HDR_BUS_BYTES / 2) {1'b1}}
  };

  logic              ar_fire;
  logic              r_fire;
  logic              aw_fire;
  logic              w_fire;
  logic              b_fire;
  logic              ar_ends_page;
  logic              aw_ends_page;
  int unsigned       reads_open;
  int unsigned       writes_open;
  int unsigned       read_beat;
  int unsigned       write_beat;
  logic        [7:0] read_lens    [$];
  logic        [7:0] write_lens   [$];
  logic        [7:0] read_head;
  logic        [7:0] write_head;
  int unsigned       read_queued;
  int unsigned       write_queued;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // Follow bursts from address to last beat and to response
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      reads_open  <= 0;
      writes_open <= 0;
      read_beat   <= 0;
      write_beat  <= 0;
      read_lens.delete();
      write_lens.delete();
    end else begin
      reads_open  <= reads_open + 32'(ar_fire) - 32'(r_fire && m_axi_rlast);
      writes_open <= writes_open + 32'(aw_fire) - 32'(b_fire);
      if (ar_fire) begin
        read_lens.push_back(m_axi_arlen);
      end
      if (aw_fire) begin
        write_lens.push_back(m_axi_awlen);
      end
      if (r_fire) begin
        read_beat <= m_axi_rlast ? 0 : read_beat + 1;
        if (m_axi_rlast && read_lens.size() != 0) begin
          void'(read_lens.pop_front());
        end
      end
      if (w_fire) begin
        write_beat <= m_axi_wlast ? 0 : write_beat + 1;
        if (m_axi_wlast && write_lens.size() != 0) begin
          void'(write_lens.pop_front());
        end
      end
    end
  end

  always_comb begin
    read_queued  = read_lens.size();
    write_queued = write_lens.size();
    read_head    = (read_lens.size() != 0) ? read_lens[0] : 8'd0;
    write_head   = (write_lens.size() != 0) ? write_lens[0] : 8'd0;
  end

  // Flag bursts that end exactly at a 4 KB boundary
  assign ar_ends_page = (13'(m_axi_araddr[11:0]) + (13'(m_axi_arlen) + 13'd1) * 13'd32) == 13'd4096;
  assign aw_ends_page = (13'(m_axi_awaddr[11:0]) + (13'(m_axi_awlen) + 13'd1) * 13'd32) == 13'd4096;

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Reset
  assert_reset_valids :
  assert property (disable iff (1'b0) !aresetn |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else $error("%m: memory request valid after a reset edge");

  assert_readies :
  assert property (disable iff (1'b0) m_axi_rready == aresetn && m_axi_bready == aresetn)
  else $error("%m: rready %0b, bready %0b with aresetn %0b", m_axi_rready, m_axi_bready, aresetn);

  // Payloads held until taken
  assert_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ))
  else $error("%m: read address dropped or changed before arready");

  assert_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else $error("%m: write address dropped or changed before awready");

  assert_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("%m: write data dropped or changed before wready");

  // Burst fields
  assert_ar_fields :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_araddr[4:0] == 5'd0
      && m_axi_arlen < 8'(MAX_WORDS))
  else $error("%m: read burst at %h, len %0d, wrong fields", m_axi_araddr, m_axi_arlen);

  assert_aw_fields :
  assert property (m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awaddr[4:0] == 5'd0
      && m_axi_awlen < 8'(MAX_WORDS))
  else $error("%m: write burst at %h, len %0d, wrong fields", m_axi_awaddr, m_axi_awlen);

  assert_ar_page :
  assert property (m_axi_arvalid |-> 13'(m_axi_araddr[11:0])
      + (13'(m_axi_arlen) + 13'd1) * 13'd32 <= 13'd4096)
  else $error("%m: read burst at %h crosses 4 KB", m_axi_araddr);

  assert_aw_page :
  assert property (m_axi_awvalid |-> 13'(m_axi_awaddr[11:0])
      + (13'(m_axi_awlen) + 13'd1) * 13'd32 <= 13'd4096)
  else $error("%m: write burst at %h crosses 4 KB", m_axi_awaddr);

  // Write data after its address, last beat marked
  assert_w_after_aw :
  assert property (m_axi_wvalid |-> write_queued != 0)
  else $error("%m: write data with no address transfer before it");

  assert_wlast :
  assert property (m_axi_wvalid && write_queued != 0
      |-> m_axi_wlast == (write_beat == int'(write_head)))
  else $error("%m: wlast %0b on beat %0d of %0d", m_axi_wlast, write_beat, write_head + 1);

  // Strobes: whole words, or the low half on a burst's last beat with zeros above
  assert_wstrb :
  assert property (m_axi_wvalid |-> m_axi_wstrb == STRB_FULL
      || (m_axi_wstrb == STRB_HALF && m_axi_wlast && m_axi_wdata[HALF_W+:HALF_W] == '0))
  else $error("%m: write strobe %h", m_axi_wstrb);

  // Outstanding limits
  assert_reads_open :
  assert property (reads_open <= MAX_OUTSTANDING)
  else $error("%m: %0d read bursts outstanding", reads_open);

  assert_writes_open :
  assert property (writes_open <= MAX_OUTSTANDING)
  else $error("%m: %0d write bursts outstanding", writes_open);

  // Memory side, kept by the interconnect
  assert_r_expected :
  assert property (m_axi_rvalid |-> read_queued != 0)
  else $error("%m: read data with no read burst outstanding");

  assert_rlast :
  assert property (m_axi_rvalid && read_queued != 0 |-> m_axi_rlast == (read_beat == int'(read_head)))
  else $error("%m: rlast %0b on beat %0d of %0d", m_axi_rlast, read_beat, read_head + 1);

  assert_b_expected :
  assert property (m_axi_bvalid |-> writes_open != 0)
  else $error("%m: write response with no write burst outstanding");

  // Cover points
  cover_read_page_end :
  cover property (ar_fire && ar_ends_page && m_axi_arlen != 8'(MAX_WORDS - 1));

  cover_write_page_end :
  cover property (aw_fire && aw_ends_page && m_axi_awlen != 8'(MAX_WORDS - 1));

  cover_half_word :
  cover property (w_fire && m_axi_wstrb == STRB_HALF);

  cover_reads_full :
  cover property (reads_open == MAX_OUTSTANDING);

  cover_writes_full :
  cover property (writes_open == MAX_OUTSTANDING);

  cover_read_error :
  cover property (r_fire && m_axi_rresp inside {2'b10, 2'b11});

  cover_write_error :
  cover property (b_fire && m_axi_bresp inside {2'b10, 2'b11});

endmodule

bind dpl_hdr_top dpl_hdr_axi_checker u_axi_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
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
    .m_axi_bresp  (m_axi_bresp)
);
