// HDR frame barrier checker

module dpl_hdr_barrier_checker #(
    parameter int FRAMES_W = 5,
    parameter int FLIGHT_W = 6
) (
    input logic aclk,
    input logic aresetn,

    input logic fe_sof_take,
    input logic frame_written,
    input logic wr_frame_done,
    input logic space_ok,
    input logic state_ok,
    input logic state_take,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  logic                aw_fire;
  logic                b_fire;
  logic                pending_reg;
  logic                done_seen_reg;
  logic [FRAMES_W-1:0] open_frames_reg;
  logic [FLIGHT_W-1:0] in_flight_reg;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // Note a handled start of frame until the barrier opens, and a write
  // completion until the barrier takes it
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      pending_reg   <= 1'b0;
      done_seen_reg <= 1'b0;
    end else begin
      pending_reg   <= fe_sof_take || (pending_reg && !frame_written);
      done_seen_reg <= wr_frame_done || (done_seen_reg && !frame_written);
    end
  end

  // Count frames handled whose writes are not done, and write bursts on the bus
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      open_frames_reg <= '0;
      in_flight_reg   <= '0;
    end else begin
      open_frames_reg <= open_frames_reg + FRAMES_W'(fe_sof_take) - FRAMES_W'(wr_frame_done);
      in_flight_reg   <= in_flight_reg + FLIGHT_W'(aw_fire) - FLIGHT_W'(b_fire);
    end
  end

`ifdef FORMAL

  // Immediate forms, proved without a bound
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!fe_sof_take || !pending_reg);
      assert property (!state_take || (state_ok && space_ok));
      assert property (!frame_written || done_seen_reg);
      assert property (!wr_frame_done || open_frames_reg != '0);
      assert property (!fe_sof_take || (open_frames_reg == '0 && in_flight_reg == '0
          && !m_axi_awvalid));
      cover property (frame_written);
    end
  end

`else

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Frame order at the front end and the registers
  assert_barrier_sof_after_written :
  assert property (fe_sof_take |-> !pending_reg)
  else $error("%m: start of frame handled before the previous frame was written");

  assert_barrier_admit :
  assert property (state_take |-> state_ok && space_ok)
  else $error("%m: beat admitted without room or a state credit");

  assert_barrier_written_after_done :
  assert property (frame_written |-> done_seen_reg)
  else $error("%m: frame_written with no write completion since the last one");

  assert_barrier_done_of_open_frame :
  assert property (wr_frame_done |-> open_frames_reg != '0)
  else $error("%m: write completion with no frame open");

  assert_barrier_writes_answered :
  assert property (fe_sof_take |-> open_frames_reg == '0 && in_flight_reg == '0 && !m_axi_awvalid)
  else
    $error(
        "%m: start of frame with %0d frames unwritten and %0d write bursts outstanding",
        open_frames_reg,
        in_flight_reg
    );

`endif

endmodule

// The proof harness instantiates its own copy
`ifndef FORMAL

bind dpl_hdr_top dpl_hdr_barrier_checker u_barrier_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .fe_sof_take  (fe_sof_take),
    .frame_written(frame_written),
    .wr_frame_done(wr_frame_done),
    .space_ok     (space_ok),
    .state_ok     (state_ok),
    .state_take   (state_take),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);

`endif
