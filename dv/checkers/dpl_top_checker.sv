// Port protocol checker for dpl_top

`include "dpl_defs.vh"

module dpl_top_checker (
    input wire                        aclk,
    input wire                        aresetn,
    input wire                        s_axis_video_tvalid,
    input wire                        s_axis_video_tready,
    input wire [63:0]                 s_axis_video_tdata,
    input wire [0:0]                  s_axis_video_tuser,
    input wire                        s_axis_video_tlast,
    input wire                        m_axi_awvalid,
    input wire                        m_axi_awready,
    input wire [`DPL_ADDR_W-1:0]      m_axi_awaddr,
    input wire [7:0]                  m_axi_awlen,
    input wire [2:0]                  m_axi_awsize,
    input wire [1:0]                  m_axi_awburst,
    input wire [3:0]                  m_axi_awcache,
    input wire [2:0]                  m_axi_awprot,
    input wire                        m_axi_wvalid,
    input wire                        m_axi_wready,
    input wire [`DPL_BUS_W-1:0]       m_axi_wdata,
    input wire [`DPL_BUS_BYTES-1:0]   m_axi_wstrb,
    input wire                        m_axi_wlast,
    input wire                        m_axi_bvalid,
    input wire                        m_axi_bready,
    input wire [1:0]                  m_axi_bresp,
    input wire                        s_axil_awvalid,
    input wire                        s_axil_awready,
    input wire [`DPL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0]                  s_axil_awprot,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_wready,
    input wire [31:0]                 s_axil_wdata,
    input wire [3:0]                  s_axil_wstrb,
    input wire                        s_axil_bvalid,
    input wire                        s_axil_bready,
    input wire [1:0]                  s_axil_bresp,
    input wire                        s_axil_arvalid,
    input wire                        s_axil_arready,
    input wire [`DPL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0]                  s_axil_arprot,
    input wire                        s_axil_rvalid,
    input wire                        s_axil_rready,
    input wire [31:0]                 s_axil_rdata,
    input wire [1:0]                  s_axil_rresp,
    input wire                        irq
);

  localparam QUEUE_DEPTH = 32;
  localparam MAX_OUTSTANDING = 16;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // Quiet ports in reset
  // Start at the first edge in reset, because flops reset synchronously hold any value before it.
  // The sequence samples aresetn at both edges, because $past holds a random value at the first edge.
  a_reset_quiet :
  assert property (@(posedge aclk) !aresetn ##1 !aresetn |-> !s_axis_video_tready && !s_axil_awready && !s_axil_wready
                   && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid
                   && !m_axi_wvalid && !irq)
  else $error("port active while aresetn is low");

  // Video stream handshake
  a_video_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axis_video_tvalid && !s_axis_video_tready |=> s_axis_video_tvalid
                   && $stable(s_axis_video_tdata) && $stable(s_axis_video_tuser) && $stable(s_axis_video_tlast))
  else $error("video beat changed before tready");

  // Write address channel
  a_aw_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr)
                   && $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst)
                   && $stable(m_axi_awcache) && $stable(m_axi_awprot))
  else $error("AW changed before awready");

  a_aw_fields :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_awvalid |-> m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01
                   && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awaddr[4:0] == 5'd0)
  else $error("AW fields outside the specification");

  a_aw_4k :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd32 <= 13'd4096)
  else $error("burst crosses a 4 KB boundary");

  // Write data channel
  a_w_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
                   && $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  else $error("W changed before wready");

  // Write response channel
  a_b_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bresp))
  else $error("B changed before bready");

  // Track burst lengths for wlast
  reg [7:0] len_queue_reg[0:QUEUE_DEPTH-1];
  reg [4:0] len_head_reg;
  reg [4:0] len_tail_reg;
  reg [5:0] len_count_reg;
  reg [7:0] beat_reg;
  reg [5:0] outstanding_reg;

  wire       queue_empty = len_count_reg == 6'd0;
  wire [7:0] front_len = queue_empty ? m_axi_awlen : len_queue_reg[len_head_reg];
  wire       burst_end = w_fire && beat_reg == front_len;

  always @(posedge aclk) begin
    if (!aresetn) begin
      len_head_reg <= 5'd0;
      len_tail_reg <= 5'd0;
      len_count_reg <= 6'd0;
      beat_reg <= 8'd0;
      outstanding_reg <= 6'd0;
    end else begin
      if (aw_fire) begin
        len_queue_reg[len_tail_reg] <= m_axi_awlen;
        len_tail_reg <= len_tail_reg + 5'd1;
      end
      if (burst_end) len_head_reg <= len_head_reg + 5'd1;
      len_count_reg <= len_count_reg + {5'd0, aw_fire} - {5'd0, burst_end};
      if (w_fire) beat_reg <= burst_end ? 8'd0 : beat_reg + 8'd1;
      outstanding_reg <= outstanding_reg + {5'd0, aw_fire} - {5'd0, b_fire};
    end
  end

  a_w_after_aw :
  assert property (@(posedge aclk) disable iff (!aresetn) w_fire |-> !queue_empty || aw_fire)
  else $error("W beat before its AW transfer");

  a_wlast :
  assert property (@(posedge aclk) disable iff (!aresetn) w_fire |-> m_axi_wlast == (beat_reg == front_len))
  else $error("wlast not on the last beat of the burst");

  a_outstanding :
  assert property (@(posedge aclk) disable iff (!aresetn) outstanding_reg <= MAX_OUTSTANDING)
  else $error("more than 16 bursts outstanding");

  a_b_expected :
  assert property (@(posedge aclk) disable iff (!aresetn) m_axi_bvalid |-> outstanding_reg != 6'd0)
  else $error("response with no burst outstanding");

  // Control interface handshakes
  a_axil_aw_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr)
                   && $stable(s_axil_awprot))
  else $error("AXI4-Lite AW changed before awready");

  a_axil_w_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata)
                   && $stable(s_axil_wstrb))
  else $error("AXI4-Lite W changed before wready");

  a_axil_b_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("AXI4-Lite B changed before bready");

  a_axil_ar_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr)
                   && $stable(s_axil_arprot))
  else $error("AXI4-Lite AR changed before arready");

  a_axil_r_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata)
                   && $stable(s_axil_rresp))
  else $error("AXI4-Lite R changed before rready");

  // Count control transfers in flight
  reg [1:0] axil_aw_reg;
  reg [1:0] axil_w_reg;
  reg [1:0] axil_ar_reg;

  wire axil_aw_fire = s_axil_awvalid && s_axil_awready;
  wire axil_w_fire = s_axil_wvalid && s_axil_wready;
  wire axil_b_fire = s_axil_bvalid && s_axil_bready;
  wire axil_ar_fire = s_axil_arvalid && s_axil_arready;
  wire axil_r_fire = s_axil_rvalid && s_axil_rready;

  always @(posedge aclk) begin
    if (!aresetn) begin
      axil_aw_reg <= 2'd0;
      axil_w_reg <= 2'd0;
      axil_ar_reg <= 2'd0;
    end else begin
      axil_aw_reg <= axil_aw_reg + {1'b0, axil_aw_fire} - {1'b0, axil_b_fire};
      axil_w_reg <= axil_w_reg + {1'b0, axil_w_fire} - {1'b0, axil_b_fire};
      axil_ar_reg <= axil_ar_reg + {1'b0, axil_ar_fire} - {1'b0, axil_r_fire};
    end
  end

  a_axil_b_expected :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_bvalid |-> axil_aw_reg != 2'd0 && axil_w_reg != 2'd0)
  else $error("AXI4-Lite write response before address and data");

  a_axil_r_expected :
  assert property (@(posedge aclk) disable iff (!aresetn) s_axil_rvalid |-> axil_ar_reg != 2'd0)
  else $error("AXI4-Lite read data before its address");

endmodule

bind dpl_top dpl_top_checker u_dpl_top_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .s_axis_video_tdata (s_axis_video_tdata),
    .s_axis_video_tuser (s_axis_video_tuser),
    .s_axis_video_tlast (s_axis_video_tlast),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bresp        (m_axi_bresp),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awprot      (s_axil_awprot),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_arprot      (s_axil_arprot),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .irq                (irq)
);
