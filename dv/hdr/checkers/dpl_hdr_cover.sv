// HDR test plan cover points

module dpl_hdr_cover (
    input logic aclk,
    input logic aresetn,

    input logic s_axis_video_tvalid,
    input logic s_axis_video_tready,

    input logic m_axis_video_tvalid,
    input logic m_axis_video_tready,

    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic       m_axi_rlast,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [ 7:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,

    input logic irq,

    // The front end handles a start of frame in this cycle
    input logic fe_sof_take
);

  localparam logic [7:0] COMMIT_ADDR = 8'h0C;
  localparam OUTSTANDING_W = 6;

  // Tell the harness the cycle of every start of frame handled
  import "DPI-C" function void dpl_hdr_cover_sof_take();
  always @(posedge aclk) begin
    if (aresetn && fe_sof_take) dpl_hdr_cover_sof_take();
  end

  // Find the cycle in which a COMMIT write is taken, the later of its aw and w transfers
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  logic aw_held;
  logic aw_commit;
  logic w_held;
  logic w_go;
  wire write_taken = (aw_held || aw_fire) && (w_held || w_fire) && (aw_fire || w_fire);
  wire write_commit = aw_fire ? s_axil_awaddr == COMMIT_ADDR : aw_commit;
  wire write_go = w_fire ? s_axil_wdata[0] && s_axil_wstrb[0] : w_go;
  wire commit_write = write_taken && write_commit && write_go;
  always_ff @(posedge aclk) begin
    if (!aresetn || write_taken) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      aw_commit <= 1'b0;
      w_go <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held <= 1'b1;
        aw_commit <= s_axil_awaddr == COMMIT_ADDR;
      end
      if (w_fire) begin
        w_held <= 1'b1;
        w_go <= s_axil_wdata[0] && s_axil_wstrb[0];
      end
    end
  end

  // Bursts outstanding at the memory port
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_mem_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  logic [OUTSTANDING_W-1:0] reads_out;
  logic [OUTSTANDING_W-1:0] writes_out;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      reads_out <= '0;
      writes_out <= '0;
    end else begin
      reads_out <= reads_out + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(r_last_fire);
      writes_out <= writes_out + OUTSTANDING_W'(aw_mem_fire) - OUTSTANDING_W'(b_fire);
    end
  end

  // Remember the last cycle's commit and start of frame
  logic commit_before;
  logic sof_before;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      commit_before <= 1'b0;
      sof_before <= 1'b0;
    end else begin
      commit_before <= commit_write;
      sof_before <= fe_sof_take;
    end
  end

  default clocking @(posedge aclk); endclocking
  default disable iff (!aresetn);

  // COMMIT around the start of frame
  c_sof_take : cover property (fe_sof_take);
  c_commit_sof_same_cycle : cover property (commit_write && fe_sof_take);
  c_commit_cycle_before_sof : cover property (commit_before && fe_sof_take);
  c_commit_cycle_after_sof : cover property (commit_write && sof_before);

  // Memory
  c_read_error : cover property (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  c_write_error : cover property (b_fire && m_axi_bresp[1]);
  c_reads_outstanding_16 : cover property (reads_out == OUTSTANDING_W'(16));
  c_writes_outstanding_16 : cover property (writes_out == OUTSTANDING_W'(16));
  c_read_and_write_stalled : cover property (m_axi_arvalid && !m_axi_arready && m_axi_awvalid && !m_axi_awready);

  // Reset under traffic
  c_reset_reads_outstanding : cover property (@(posedge aclk) disable iff (1'b0) !aresetn && reads_out != '0);
  c_reset_writes_outstanding : cover property (@(posedge aclk) disable iff (1'b0) !aresetn && writes_out != '0);

  // Streams and interrupt
  c_input_stall : cover property (s_axis_video_tvalid && !s_axis_video_tready);
  c_output_stall : cover property (m_axis_video_tvalid && !m_axis_video_tready);
  c_irq : cover property ($rose(irq));

endmodule

bind dpl_hdr_top dpl_hdr_cover u_hdr_cover (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .m_axis_video_tvalid(m_axis_video_tvalid),
    .m_axis_video_tready(m_axis_video_tready),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bresp        (m_axi_bresp),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .irq                (irq),
    .fe_sof_take        (fe_sof_take)
);
