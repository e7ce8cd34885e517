// State reader proof harness

// Shrink the read FIFO to 20 words, which still puts it in RAM with the
// read-ahead buffer as built and holds a row of the harness with room to
// spare. The unit takes its depth from the header alone, so the header is
// read first and the depth redefined before the unit.
`include "dpl_hdr_defs.vh"
`undef DPL_HDR_RD_FIFO_DEPTH
`define DPL_HDR_RD_FIFO_DEPTH 20

module dpl_hdr_rd_formal #(
    parameter int BEATS_W = 5,
    parameter int ROWS_W  = 2,
    parameter int WHOLE   = 0,
    parameter int TALLY_W = 10,
    parameter int DATA_W  = 2
) (
    input logic aclk,

    // Free choices of the environment
    input logic                reset_request,
    input logic                arready,
    input logic                rvalid_request,
    input logic [         1:0] rresp_request,
    input logic [2*DATA_W-1:0] rdata_request,
    input logic                start_request,
    input logic                restart_request,
    input logic [         1:0] buffer_request,
    input logic [ BEATS_W-1:0] beats_request,
    input logic [  ROWS_W-1:0] rows_request,
    input logic [         6:0] base_request,
    input logic [         6:0] pitch_request,
    input logic [         6:0] stride_request,
    input logic                take_request,
    input logic                pop_request
);

  localparam int X_W = `DPL_HDR_X_W;
  localparam int Y_W = `DPL_HDR_Y_W;
  localparam int HALF_W = `DPL_HDR_BUS_W / 2;

  logic                             init_reg = 1'b1;
  logic                             aresetn;

  logic                             m_axi_arvalid;
  logic [      `DPL_HDR_ADDR_W-1:0] m_axi_araddr;
  logic [                      7:0] m_axi_arlen;
  logic [                      2:0] m_axi_arsize;
  logic [                      1:0] m_axi_arburst;
  logic [                      3:0] m_axi_arcache;
  logic [                      2:0] m_axi_arprot;
  logic                             m_axi_rvalid;
  logic                             m_axi_rready;
  logic [       `DPL_HDR_BUS_W-1:0] m_axi_rdata;
  logic [                      1:0] m_axi_rresp;
  logic                             m_axi_rlast;
  logic [                  X_W-1:0] act_width;
  logic [                  Y_W-1:0] act_height;
  logic [      `DPL_HDR_ADDR_W-1:0] act_base;
  logic [     `DPL_HDR_PITCH_W-1:0] act_pitch;
  logic [    `DPL_HDR_STRIDE_W-1:0] act_stride;
  logic                             sof_take;
  logic                             frame_start;
  logic                             frame_restart;
  logic [                      1:0] frame_rd_buf;
  logic                             state_ok;
  logic                             state_take;
  logic                             state_pop;
  logic [`DPL_HDR_STATE_BEAT_W-1:0] state_data;
  logic                             rd_error;

  // Reset in the first cycle, then whenever the environment asks
  always_ff @(posedge aclk) init_reg <= 1'b0;
  assign aresetn = !init_reg && !reset_request;

  // Front end: a frame of beats x rows state beats, each taken with a credit
  // and used later in order, and the next start of frame only once all are used
  logic [BEATS_W-1:0] beats_reg;
  logic [ ROWS_W-1:0] rows_reg;
  logic [        6:0] base_reg;
  logic [        6:0] pitch_reg;
  logic [        6:0] stride_reg;
  logic               open_reg;
  logic               started_reg;
  logic [TALLY_W-1:0] taken_reg;
  logic [TALLY_W-1:0] used_reg;
  logic [TALLY_W-1:0] frame_beats;
  logic               finished;

  assign frame_beats = TALLY_W'(beats_reg) * (TALLY_W'(rows_reg) + 1'b1);

  assign sof_take = aresetn && start_request && !frame_start && finished
      && (!started_reg || (taken_reg == frame_beats && used_reg == taken_reg));
  assign state_take = take_request && state_ok && open_reg && taken_reg != frame_beats;
  assign state_pop = pop_request && open_reg && used_reg != taken_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      frame_start   <= 1'b0;
      frame_restart <= 1'b0;
      frame_rd_buf  <= 2'd0;
      open_reg      <= 1'b0;
      started_reg   <= 1'b0;
      taken_reg     <= '0;
      used_reg      <= '0;
      beats_reg     <= BEATS_W'(2);
      rows_reg      <= '0;
      base_reg      <= '0;
      pitch_reg     <= '0;
      stride_reg    <= '0;
    end else begin
      frame_start <= sof_take;
      if (sof_take) begin
        frame_restart <= restart_request;
        frame_rd_buf  <= buffer_request;
        open_reg      <= 1'b0;
        started_reg   <= 1'b1;
        taken_reg     <= '0;
        used_reg      <= '0;
        if (WHOLE != 0) begin
          beats_reg <= (beats_request[BEATS_W-1:1] == '0) ? BEATS_W'(2)
              : {beats_request[BEATS_W-1:1], 1'b0};
        end else begin
          beats_reg <= (beats_request == '0) ? BEATS_W'(1) : beats_request;
        end
        rows_reg   <= rows_request;
        base_reg   <= base_request;
        pitch_reg  <= pitch_request;
        stride_reg <= stride_request;
      end else begin
        if (frame_start) begin
          open_reg <= 1'b1;
        end
        taken_reg <= taken_reg + TALLY_W'(state_take);
        used_reg  <= used_reg + TALLY_W'(state_pop);
      end
    end
  end

  // Active set from the start of frame on, with the low address bits free
  assign act_width  = X_W'({beats_reg, 2'b00});
  assign act_height = Y_W'(rows_reg) + 1'b1;
  assign act_base   = `DPL_HDR_ADDR_W'({base_reg, 5'd0});
  assign act_pitch  = `DPL_HDR_PITCH_W'({pitch_reg, 5'd0});
  assign act_stride = `DPL_HDR_STRIDE_W'({stride_reg, 5'd0});

  // Memory: bursts answered in order, each with its own length. Beats are
  // also held to the words owed, so an unreachable state that disagrees with
  // the queue only stalls.
  localparam int QUEUE = `DPL_HDR_OUTSTANDING;
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam int FLIGHT_W = QUEUE_W + 2;

  logic [         3:0] length_reg [QUEUE];
  logic [ QUEUE_W-1:0] head_reg;
  logic [ QUEUE_W-1:0] tail_reg;
  logic [         3:0] beat_reg;
  logic [FLIGHT_W-1:0] bursts_reg;
  logic [ TALLY_W-1:0] words_reg;
  logic                ar_fire;
  logic                r_fire;

  assign ar_fire = m_axi_arvalid && arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign m_axi_rvalid = aresetn && rvalid_request && bursts_reg != '0 && words_reg != '0;
  assign m_axi_rlast = beat_reg == length_reg[head_reg];
  assign m_axi_rresp = rresp_request;

  genvar half;
  generate
    for (half = 0; half < 2; half++) begin : g_half
      assign m_axi_rdata[half*HALF_W+:HALF_W] = HALF_W'(rdata_request[half*DATA_W+:DATA_W]);
    end
  endgenerate

  always_ff @(posedge aclk) begin
    if (ar_fire) begin
      length_reg[tail_reg] <= m_axi_arlen[3:0];
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      head_reg   <= '0;
      tail_reg   <= '0;
      beat_reg   <= '0;
      bursts_reg <= '0;
      words_reg  <= '0;
    end else begin
      if (ar_fire) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (r_fire) begin
        beat_reg <= m_axi_rlast ? '0 : beat_reg + 1'b1;
        if (m_axi_rlast) begin
          head_reg <= head_reg + 1'b1;
        end
      end
      bursts_reg <= bursts_reg + FLIGHT_W'(ar_fire) - FLIGHT_W'(r_fire && m_axi_rlast);
      words_reg  <= words_reg + (ar_fire ? TALLY_W'(m_axi_arlen) + 1'b1 : '0) - TALLY_W'(r_fire);
    end
  end

  // With WHOLE, rows are whole bus words and the next start of frame also
  // waits until the reader has finished the frame's reads, so the unbounded
  // proof needs no frame totals. The bounded proof runs without it and
  // checks that the reader is drained by then.
  assign finished = (WHOLE == 0) || (!u_dut.u_burst.load_reg && !u_dut.u_burst.active_reg
      && !u_dut.u_burst.head_valid_reg && !m_axi_arvalid && words_reg == '0 && bursts_reg == '0
      && !u_dut.r_valid_reg
      && u_dut.credit_add_reg == 2'd0 && u_dut.u_fifo.empty);

  dpl_hdr_rd u_dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .act_width    (act_width),
      .act_height   (act_height),
      .act_base     (act_base),
      .act_pitch    (act_pitch),
      .act_stride   (act_stride),
      .sof_take     (sof_take),
      .frame_start  (frame_start),
      .frame_restart(frame_restart),
      .frame_rd_buf (frame_rd_buf),
      .state_ok     (state_ok),
      .state_take   (state_take),
      .state_pop    (state_pop),
      .state_data   (state_data),
      .rd_error     (rd_error)
  );

  // Relations between the harness, the checker and the unit that the
  // induction needs
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (used_reg <= taken_reg && taken_reg <= frame_beats);
      assert property (u_dut.u_rd_credit_checker.pending_reg
          == (u_dut.u_rd_credit_checker.reading_reg ? taken_reg - used_reg : '0));
      assert property (32'(bursts_reg) == 32'(u_dut.u_rd_credit_checker.in_flight_reg));
      assert property (words_reg == u_dut.u_rd_credit_checker.owed_reg);
      assert property (!u_dut.u_rd_credit_checker.reading_reg
          || (u_dut.u_rd_credit_checker.pop_beat_reg < u_dut.row_beats
          && u_dut.pop_left_reg == ((u_dut.u_rd_credit_checker.pop_beat_reg == '0)
          ? '0 : u_dut.row_beats - u_dut.u_rd_credit_checker.pop_beat_reg)));
      assert property (u_dut.u_rd_credit_checker.reading_reg || ((WHOLE == 0) || (finished
          && u_dut.u_fifo.count == '0 && u_dut.reserved_reg == '0 && u_dut.outstanding_reg == '0
          && u_dut.u_rd_credit_checker.ready_reg == '0 && u_dut.credit_reg == '0
          && u_dut.u_rd_credit_checker.pending_reg == '0)));
      assert property (u_dut.pop_odd_reg == u_dut.u_rd_credit_checker.pop_high_reg);
      assert property (started_reg || (!open_reg && !frame_start && u_dut.restart_reg));
      assert property (!started_reg || frame_start || u_dut.restart_reg == frame_restart);
      assert property (!frame_start || !open_reg);
      assert property (!(u_dut.u_burst.head_valid_reg && u_dut.u_burst.head_frame_end_reg)
          || !u_dut.u_burst.active_reg);
      assert property (!u_dut.u_burst.active_reg || (u_dut.u_burst.left_reg != '0
          && u_dut.u_burst.rows_left_reg != '0 && u_dut.u_burst.row_words_reg != '0));
      assert property (!u_dut.u_burst.head_valid_reg || (u_dut.u_burst.head_words_reg != '0
          && u_dut.u_burst.head_words_reg <= 5'd16));
      assert property (!u_dut.u_burst.load_reg || !u_dut.u_burst.active_reg);
      assert property (!u_dut.ar_valid_reg || 32'(u_dut.ar_len_reg) + 1 <= 16);
      assert property (32'(u_dut.u_fifo.count) == 32'(u_dut.u_fifo.g_ram.ram_count_reg)
          + 32'(u_dut.u_fifo.g_ram.ahead_count_reg) + 32'(u_dut.u_fifo.g_ram.rd_valid_reg));
      assert property (32'(u_dut.u_fifo.g_ram.ahead_count_reg) + 32'(u_dut.u_fifo.g_ram.rd_valid_reg)
          <= 3);
      assert property (u_dut.u_rd_credit_checker.reading_reg == (open_reg && !frame_restart));
      assert property ((WHOLE == 0) || (!beats_reg[0] && u_dut.u_rd_credit_checker.singles_reg == '0
          && u_dut.u_rd_credit_checker.pop_high_reg == u_dut.u_rd_credit_checker.pop_beat_reg[0]));
    end
  end

  // Read channel rules on the unit's side
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (m_axi_rready);
      assert property (m_axi_arlen[7:4] == 4'd0);
      assert property (!state_take || state_ok);
      cover property (sof_take && started_reg && !frame_restart && rows_reg != '0);
    end
  end

endmodule

// Checker with the harness's sizes
bind dpl_hdr_rd dpl_hdr_rd_credit_checker #(
    .FIFO_DEPTH     (FIFO_DEPTH),
    .MAX_OUTSTANDING(`DPL_HDR_OUTSTANDING),
    .COUNT_W        (COUNT_W),
    .CREDIT_W       (CREDIT_W),
    .OUT_W          (OUT_W),
    .X_W            (`DPL_HDR_X_W),
    .Y_W            (`DPL_HDR_Y_W),
    .HALF_W         (HALF_W),
    .SLICE_W        (2),
    .TALLY_W        (10)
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
