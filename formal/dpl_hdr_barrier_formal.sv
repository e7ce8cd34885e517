// Frame barrier proof harness

`include "dpl_hdr_defs.vh"

module dpl_hdr_barrier_formal #(
    parameter int IN_FLIGHT = 3,
    parameter int DEPTH     = 32,
    parameter int ROOM_HELD = 0,
    parameter int BEATS_W   = 4,
    parameter int ROWS_W    = 2
) (
    input logic aclk,

    // Free choices of the environment
    input logic               reset_request,
    input logic               awready,
    input logic               wready,
    input logic               bvalid_request,
    input logic [        1:0] bresp_request,
    input logic               start_request,
    input logic [BEATS_W-1:0] beats_request,
    input logic [ ROWS_W-1:0] rows_request,
    input logic [        6:0] base_request,
    input logic [        6:0] stride_request,
    input logic               beat_request,
    input logic               out_written_request,
    input logic               out_taken_request,
    input logic               idle_request
);

  localparam int X_W = `DPL_HDR_X_W;
  localparam int Y_W = `DPL_HDR_Y_W;
  localparam int AGE_W = $clog2(IN_FLIGHT + 2);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(IN_FLIGHT + 1);

  logic                          init_reg = 1'b1;
  logic                          aresetn;

  logic                          m_axi_awvalid;
  logic [   `DPL_HDR_ADDR_W-1:0] m_axi_awaddr;
  logic [                   7:0] m_axi_awlen;
  logic [                   2:0] m_axi_awsize;
  logic [                   1:0] m_axi_awburst;
  logic [                   3:0] m_axi_awcache;
  logic [                   2:0] m_axi_awprot;
  logic                          m_axi_wvalid;
  logic [    `DPL_HDR_BUS_W-1:0] m_axi_wdata;
  logic [`DPL_HDR_BUS_BYTES-1:0] m_axi_wstrb;
  logic                          m_axi_wlast;
  logic                          m_axi_bvalid;
  logic                          m_axi_bready;
  logic [                   1:0] m_axi_bresp;
  logic [               X_W-1:0] act_width;
  logic [               Y_W-1:0] act_height;
  logic                          fe_sof_take;
  logic                          frame_start;
  logic [                   1:0] frame_wr_buf;
  logic                          frame_written;
  logic                          s_valid;
  logic                          s_eol;
  logic                          s_eof;
  logic                          wr_space_ok;
  logic                          wr_frame_done;
  logic                          wr_error;

  // Reset in the first cycle, then whenever the environment asks
  always_ff @(posedge aclk) init_reg <= 1'b0;
  assign aresetn = !init_reg && !reset_request;

  // Front end as proved on its own: a start of frame is handled at most once
  // between two frame_written pulses, the first one freely after reset. Rows
  // hold at least four beats, as in the writer's proof.
  logic [BEATS_W-1:0] beats_reg;
  logic [ ROWS_W-1:0] rows_reg;
  logic [        6:0] base_reg;
  logic [        6:0] stride_reg;
  logic               in_flight_reg;
  logic               open_reg;
  logic [BEATS_W-1:0] column_reg;
  logic [ ROWS_W-1:0] row_reg;
  logic               sent_all_reg;
  logic [  AGE_W-1:0] ok_age_reg;

  assign fe_sof_take = aresetn && start_request && !in_flight_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_flight_reg <= 1'b0;
      frame_start   <= 1'b0;
      frame_wr_buf  <= 2'd0;
      open_reg      <= 1'b0;
      beats_reg     <= BEATS_W'(4);
      rows_reg      <= '0;
      base_reg      <= '0;
      stride_reg    <= '0;
    end else begin
      in_flight_reg <= fe_sof_take || (in_flight_reg && !frame_written);
      frame_start   <= fe_sof_take;
      if (fe_sof_take) begin
        frame_wr_buf <= (frame_wr_buf == 2'd2) ? 2'd0 : frame_wr_buf + 1'b1;
        open_reg     <= 1'b0;
        beats_reg    <= (beats_request < BEATS_W'(4)) ? BEATS_W'(4) : beats_request;
        rows_reg     <= rows_request;
        base_reg     <= base_request;
        stride_reg   <= stride_request;
      end else if (frame_start) begin
        open_reg <= 1'b1;
      end
    end
  end

  assign act_width  = X_W'({beats_reg, 2'b00});
  assign act_height = Y_W'(rows_reg) + 1'b1;

  // Beats of the frame in raster order, each admitted while wr_space_ok was
  // high within the last IN_FLIGHT cycles
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      ok_age_reg <= AGE_LIMIT;
    end else if (wr_space_ok) begin
      ok_age_reg <= AGE_W'(1);
    end else if (ok_age_reg != AGE_LIMIT) begin
      ok_age_reg <= ok_age_reg + 1'b1;
    end
  end

  // With ROOM_HELD the writer's FIFO is also never offered a word while full,
  // which takes the space rule out of the unbounded proof; the bounded proof
  // runs without it and checks the rule itself.
  logic room;

  assign room = (ROOM_HELD == 0) || 32'(u_wr.fifo_count) < DEPTH;
  assign s_valid = aresetn && beat_request && open_reg && !sent_all_reg && room
      && (wr_space_ok || ok_age_reg <= AGE_W'(IN_FLIGHT));
  assign s_eol = column_reg == beats_reg - 1'b1;
  assign s_eof = s_eol && row_reg == rows_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn || fe_sof_take) begin
      column_reg   <= '0;
      row_reg      <= '0;
      sent_all_reg <= 1'b0;
    end else if (s_valid) begin
      column_reg <= s_eol ? '0 : column_reg + 1'b1;
      if (s_eol) begin
        row_reg <= row_reg + 1'b1;
      end
      if (s_eof) begin
        sent_all_reg <= 1'b1;
      end
    end
  end

  // Memory: a response only for a burst with its address and all its data
  localparam int SLAVE_W = 6;

  logic [SLAVE_W-1:0] address_count_reg;
  logic [SLAVE_W-1:0] data_count_reg;
  logic               aw_fire;
  logic               w_last_fire;
  logic               b_fire;

  assign aw_fire = m_axi_awvalid && awready;
  assign w_last_fire = m_axi_wvalid && wready && m_axi_wlast;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign m_axi_bvalid = aresetn && bvalid_request && address_count_reg != '0 && data_count_reg != '0;
  assign m_axi_bresp = bresp_request;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      address_count_reg <= '0;
      data_count_reg    <= '0;
    end else begin
      address_count_reg <= address_count_reg + SLAVE_W'(aw_fire) - SLAVE_W'(b_fire);
      data_count_reg    <= data_count_reg + SLAVE_W'(w_last_fire) - SLAVE_W'(b_fire);
    end
  end

  // The memory's counts against the writer checker's, which the proof needs
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (32'(address_count_reg) == 32'(u_wr.u_wr_burst_checker.in_flight_reg));
      assert property (32'(data_count_reg) + 32'(u_wr.u_wr_burst_checker.owed_reg)
          == 32'(address_count_reg));
      assert property (!(u_wr.u_burst.head_valid_reg && u_wr.u_burst.head_frame_end_reg)
          || !u_wr.u_burst.active_reg);
      assert property (!u_wr.u_burst.active_reg || (u_wr.u_burst.left_reg != '0
          && u_wr.u_burst.rows_left_reg != '0 && u_wr.u_burst.row_words_reg != '0));
      assert property (!u_wr.u_burst.head_valid_reg || (u_wr.u_burst.head_words_reg != '0
          && u_wr.u_burst.head_words_reg <= 5'd16));
      assert property (!u_wr.u_burst.load_reg || !u_wr.u_burst.active_reg);
      assert property (u_barrier_checker.pending_reg == in_flight_reg);
      assert property (u_barrier_checker.done_seen_reg == (u_reg.wr_seen_reg || frame_written));
      assert property (!(frame_written && u_reg.wr_seen_reg));
      assert property (!u_reg.wr_seen_reg || in_flight_reg);
      assert property (u_barrier_checker.in_flight_reg == u_wr.u_wr_burst_checker.in_flight_reg);
      assert property (32'(u_barrier_checker.open_frames_reg)
          == 32'(frame_start) + 32'(u_wr.u_wr_burst_checker.frame_open_reg));
      assert property (u_barrier_checker.open_frames_reg == '0 || (in_flight_reg
          && !u_barrier_checker.done_seen_reg && !u_reg.wr_seen_reg && !frame_written));
      assert property (u_wr.u_wr_burst_checker.frame_open_reg || (u_wr.outstanding_reg == '0
          && !u_wr.b_valid_reg));
      cover property (fe_sof_take && frame_wr_buf == 2'd1);
    end
  end

  // Registers with the control port idle. The output's frame events are free,
  // so the barrier rests on the write completion alone.
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_hdr_reg u_reg (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (),
      .s_axil_awaddr    ('0),
      .s_axil_awprot    (3'd0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (),
      .s_axil_wdata     (32'd0),
      .s_axil_wstrb     (4'd0),
      .s_axil_bvalid    (),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (),
      .s_axil_araddr    ('0),
      .s_axil_arprot    (3'd0),
      .s_axil_rvalid    (),
      .s_axil_rready    (1'b1),
      .s_axil_rdata     (),
      .s_axil_rresp     (),
      .irq              (),
      .cfg_enable       (),
      .nxt_width        (),
      .nxt_height       (),
      .nxt_expo_count   (),
      .nxt_expo_counted (),
      .nxt_expo_first   (),
      .nxt_sync         (),
      .nxt_restart      (),
      .nxt_ring         (),
      .act_width        (),
      .act_height       (),
      .act_bits         (),
      .act_phase_x      (),
      .act_phase_y      (),
      .act_clip         (),
      .act_black        (),
      .act_cmax         (),
      .act_gain         (),
      .act_weight       (),
      .act_noise        (),
      .act_base         (),
      .act_pitch        (),
      .act_stride       (),
      .act_out_shift    (),
      .act_out_wide     (),
      .act_out_enable   (),
      .fe_sof_take      (fe_sof_take),
      .fe_err           ('0),
      .fe_tag_err       (1'b0),
      .fe_idle          (idle_request),
      .frame_expo       (2'd0),
      .frame_wr_buf     (frame_wr_buf),
      .rd_error         (1'b0),
      .wr_error         (wr_error),
      .wr_frame_done    (wr_frame_done),
      .out_frame_written(out_written_request),
      .out_frame_taken  (out_taken_request),
      .frame_written    (frame_written)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  dpl_hdr_wr #(
      .IN_FLIGHT(IN_FLIGHT),
      .DEPTH    (DEPTH)
  ) u_wr (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .act_width    (act_width),
      .act_height   (act_height),
      .act_base     (`DPL_HDR_ADDR_W'({base_reg, 5'd0})),
      .act_pitch    (`DPL_HDR_PITCH_W'(0)),
      .act_stride   (`DPL_HDR_STRIDE_W'({stride_reg, 5'd0})),
      .frame_start  (frame_start),
      .frame_wr_buf (frame_wr_buf),
      .s_valid      (s_valid),
      .s_eol        (s_eol),
      .s_eof        (s_eof),
      .s_state      ('0),
      .wr_space_ok  (wr_space_ok),
      .wr_frame_done(wr_frame_done),
      .wr_error     (wr_error)
  );

  dpl_hdr_barrier_checker u_barrier_checker (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .fe_sof_take  (fe_sof_take),
      .frame_written(frame_written),
      .wr_frame_done(wr_frame_done),
      .space_ok     (1'b0),
      .state_ok     (1'b0),
      .state_take   (1'b0),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(awready),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

endmodule

// Writer checker with the harness's sizes, whose accounting the barrier rests on
bind dpl_hdr_wr dpl_hdr_wr_burst_checker #(
    .MAX_OUTSTANDING(`DPL_HDR_OUTSTANDING),
    .DEPTH          (DEPTH),
    .COUNT_W        (COUNT_W),
    .OUT_W          (OUT_W),
    .X_W            (`DPL_HDR_X_W),
    .Y_W            (`DPL_HDR_Y_W),
    .TALLY_W        (10)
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
