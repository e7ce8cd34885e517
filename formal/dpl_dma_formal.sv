// Write DMA proof harness

`include "dpl_defs.vh"

module dpl_dma_formal #(
    parameter SLOTS           = 1,
    parameter WORD_DEPTH      = 16,
    parameter FLIGHT_BEATS    = 8,
    parameter MAX_OUTSTANDING = 4
) (
    input logic aclk,

    // Free choices of the environment
    input logic                 reset_request,
    input logic                 awready,
    input logic                 wready,
    input logic                 bvalid_request,
    input logic [          1:0] bresp_request,
    input logic                 start_request,
    input logic                 end_request,
    input logic [    SLOTS-1:0] word_request,
    input logic [    SLOTS-1:0] eol_request,
    input logic [    SLOTS-1:0] eof_request,
    input logic [SLOTS*6-1:0]   bytes_request,
    input logic [          7:0] age_request
);

  localparam SETTLE = 4;
  localparam LATE_WORDS = FLIGHT_BEATS / 2;
  localparam SLAVE_W = 6;

  logic init_reg = 1'b1;
  logic aresetn;

  logic                          m_axi_awvalid;
  logic [       `DPL_ADDR_W-1:0] m_axi_awaddr;
  logic [                   7:0] m_axi_awlen;
  logic [                   2:0] m_axi_awsize;
  logic [                   1:0] m_axi_awburst;
  logic [                   3:0] m_axi_awcache;
  logic [                   2:0] m_axi_awprot;
  logic                          m_axi_wvalid;
  logic [        `DPL_BUS_W-1:0] m_axi_wdata;
  logic [    `DPL_BUS_BYTES-1:0] m_axi_wstrb;
  logic                          m_axi_wlast;
  logic                          m_axi_bvalid;
  logic                          m_axi_bready;
  logic [                   1:0] m_axi_bresp;
  logic [                   7:0] act_burst_age;
  logic                          frame_start;
  logic [      `DPL_FRAME_W-1:0] frame_number;
  logic                          frame_end;
  logic                          entry_free;
  logic                          space_ok;
  logic [             SLOTS-1:0] s_word_valid;
  logic [  SLOTS*`DPL_BUS_W-1:0] s_word_data;
  logic [SLOTS*`DPL_BYTES_W-1:0] s_word_bytes;
  logic [             SLOTS-1:0] s_word_eol;
  logic [             SLOTS-1:0] s_word_eof;
  logic                          frame_done;
  logic [      `DPL_FRAME_W-1:0] done_frame;
  logic [                   1:0] done_slot;
  logic                          err;
  logic [      `DPL_FRAME_W-1:0] err_frame;
  logic                          idle;

  // Reset in the first cycle, then whenever the environment asks
  always_ff @(posedge aclk) init_reg <= 1'b0;
  assign aresetn = !init_reg && !reset_request;

  // Frame source state
  logic [`DPL_FRAME_W-1:0] number_reg;
  logic [`DPL_FRAME_W-1:0] held_number_reg;
  logic                    stream_reg;
  logic [             2:0] settle_reg;
  logic [             1:0] tag_reg;
  logic [       SLOTS-1:0] started_reg;
  logic [       SLOTS-1:0] ended_reg;
  logic [             7:0] age_reg;
  logic [             7:0] late_reg         [SLOTS];
  logic                    settled;
  logic [       SLOTS-1:0] word_allowed;
  logic                    slots_closed;

  assign settled = settle_reg == 3'd0;
  assign slots_closed = ((started_reg | s_word_valid) & ~(ended_reg | (s_word_valid & s_word_eof))) == '0;
  assign frame_start = aresetn && start_request && !stream_reg && settled && entry_free;
  assign frame_end = stream_reg && settled && end_request && slots_closed;

  // Hold the frame number and burst age from one frame start to the next
  assign frame_number = frame_start ? number_reg : held_number_reg;
  assign act_burst_age = frame_start ? age_request : age_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      number_reg  <= `DPL_FRAME_W'd1;
      held_number_reg <= `DPL_FRAME_W'd0;
      stream_reg  <= 1'b0;
      settle_reg  <= 3'd0;
      tag_reg     <= 2'd0;
      started_reg <= '0;
      ended_reg   <= '0;
      age_reg     <= 8'd0;
    end else begin
      age_reg <= act_burst_age;
      held_number_reg <= frame_number;
      if (frame_start) begin
        number_reg  <= number_reg + 1'b1;
        stream_reg  <= 1'b1;
        settle_reg  <= 3'(SETTLE);
        tag_reg     <= number_reg[1:0];
        started_reg <= '0;
        ended_reg   <= '0;
      end else begin
        if (!settled) begin
          settle_reg <= settle_reg - 1'b1;
        end
        if (frame_end) begin
          stream_reg <= 1'b0;
          settle_reg <= 3'd1;
        end
        started_reg <= started_reg | s_word_valid;
        ended_reg   <= ended_reg | (s_word_valid & s_word_eof);
      end
    end
  end

  // Words: one a slot a cycle, a bounded number after space_ok falls,
  // tagged with the frame number and zero elsewhere
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot++) begin : g_slot
      logic [5:0] bytes;

      assign word_allowed[slot] = aresetn && stream_reg && settled && !ended_reg[slot]
          && (space_ok || late_reg[slot] < 8'(LATE_WORDS));
      assign s_word_valid[slot] = word_request[slot] && word_allowed[slot];
      assign s_word_eol[slot] = eol_request[slot] || eof_request[slot];
      assign s_word_eof[slot] = eof_request[slot];
      assign bytes = bytes_request[6*slot+:6];
      assign s_word_bytes[`DPL_BYTES_W*slot+:`DPL_BYTES_W] =
          (s_word_eol[slot] && bytes != 6'd0 && bytes <= 6'd32) ? bytes : 6'd32;
      assign s_word_data[`DPL_BUS_W*slot+:`DPL_BUS_W] = {{(`DPL_BUS_W - 2) {1'b0}}, tag_reg};

      always_ff @(posedge aclk) begin
        if (!aresetn || space_ok) begin
          late_reg[slot] <= 8'd0;
        end else if (s_word_valid[slot]) begin
          late_reg[slot] <= late_reg[slot] + 1'b1;
        end
      end
    end
  endgenerate

  // Memory: responses only for bursts with address and data, in order
  logic [SLAVE_W-1:0] address_count_reg;
  logic [SLAVE_W-1:0] data_count_reg;
  logic               hold_reg;
  logic [        1:0] hold_resp_reg;
  logic               aw_fire;
  logic               wlast_fire;
  logic               b_fire;

  assign aw_fire = m_axi_awvalid && awready;
  assign wlast_fire = m_axi_wvalid && wready && m_axi_wlast;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign m_axi_bvalid = aresetn && (hold_reg || (bvalid_request && address_count_reg != '0
      && data_count_reg != '0));
  assign m_axi_bresp = hold_reg ? hold_resp_reg : bresp_request;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      address_count_reg <= '0;
      data_count_reg    <= '0;
      hold_reg          <= 1'b0;
      hold_resp_reg     <= 2'd0;
    end else begin
      address_count_reg <= address_count_reg + SLAVE_W'(aw_fire) - SLAVE_W'(b_fire);
      data_count_reg    <= data_count_reg + SLAVE_W'(wlast_fire) - SLAVE_W'(b_fire);
      hold_reg          <= m_axi_bvalid && !m_axi_bready;
      hold_resp_reg     <= m_axi_bresp;
    end
  end

  // Base, stride and pitch stay fixed, with a stride that puts lines across 4 KB
  dpl_dma #(
      .SLOTS          (SLOTS),
      .WORD_DEPTH     (WORD_DEPTH),
      .FLIGHT_BEATS   (FLIGHT_BEATS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_dut (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (awready),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bresp     (m_axi_bresp),
      .act_plane_fmt   ({SLOTS{`DPL_FMT_S0}}),
      .act_plane_base  ({SLOTS{40'h00_0010_0FC0}}),
      .act_plane_stride({SLOTS{24'h00_1FE0}}),
      .act_plane_pitch ({SLOTS{32'h0010_0000}}),
      .act_burst_age   (act_burst_age),
      .frame_start     (frame_start),
      .frame_number    (frame_number),
      .frame_end       (frame_end),
      .entry_free      (entry_free),
      .space_ok        (space_ok),
      .s_word_valid    (s_word_valid),
      .s_word_data     (s_word_data),
      .s_word_bytes    (s_word_bytes),
      .s_word_eol      (s_word_eol),
      .s_word_eof      (s_word_eof),
      .frame_done      (frame_done),
      .done_frame      (done_frame),
      .done_slot       (done_slot),
      .err             (err),
      .err_frame       (err_frame),
      .idle            (idle)
  );

endmodule
