// HDR output checker

`include "dpl_hdr_defs.vh"

module dpl_hdr_out_checker #(
    parameter int IN_FLIGHT = 20,
    parameter int DEPTH     = 64,
    parameter int MARGIN    = 2,
    parameter int COUNT_W   = $clog2(DEPTH + 1),
    parameter int FRAMES_W  = 16
) (
    input logic aclk,
    input logic aresetn,

    input logic act_out_enable,
    input logic wr_space_ok,

    input logic s_valid,
    input logic s_eof,

    input logic                      m_axis_video_tvalid,
    input logic                      m_axis_video_tready,
    input logic [`DPL_HDR_OUT_W-1:0] m_axis_video_tdata,
    input logic                      m_axis_video_tsof,
    input logic                      m_axis_video_tlast,

    input logic space_ok,
    input logic out_frame_written,
    input logic out_frame_taken,

    // FIFO and frame order state
    input logic                push,
    input logic                fifo_full,
    input logic [ COUNT_W-1:0] fifo_count,
    input logic                head_eof,
    input logic [         1:0] tails,
    input logic [FRAMES_W-1:0] lead
);

  localparam int FREE_NEEDED = IN_FLIGHT + MARGIN;

  // Frames are kept in order of their end, one bit each: 1 when the output
  // was on. The queue is deep enough for any test, and its overflow fails.
  localparam int QUEUE = 256;
  localparam int QUEUE_W = $clog2(QUEUE);

  logic             take;
  logic             take_eof;
  logic             room_reg;
  logic             start_reg;
  logic [QUEUE-1:0] kind_reg;
  logic [QUEUE_W:0] written_reg;
  logic [QUEUE_W:0] taken_reg;
  logic [QUEUE_W:0] queued;
  logic             front_valid;
  logic             front_enabled;
  logic             in_frame_reg;
  int               free;

  assign take = m_axis_video_tvalid && m_axis_video_tready;
  assign take_eof = take && head_eof;
  assign free = DEPTH - int'(fifo_count);
  assign queued = written_reg - taken_reg;

  // Oldest frame not yet reported, counting one that ends in this cycle
  assign front_valid = (queued != '0) || out_frame_written;
  assign front_enabled = (queued != '0) ? kind_reg[taken_reg[QUEUE_W-1:0]] : act_out_enable;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      written_reg  <= '0;
      taken_reg    <= '0;
      start_reg    <= 1'b1;
      room_reg     <= 1'b0;
      in_frame_reg <= 1'b0;
    end else begin
      if (out_frame_written) begin
        kind_reg[written_reg[QUEUE_W-1:0]] <= act_out_enable;
        written_reg <= written_reg + 1'b1;
      end
      if (out_frame_taken) taken_reg <= taken_reg + 1'b1;
      if (take) start_reg <= head_eof;
      room_reg <= free >= FREE_NEEDED;
      if (s_valid) in_frame_reg <= !s_eof;
    end
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Budget of the flight headroom
  initial begin
    assert_depth_budget :
    assert (DEPTH >= IN_FLIGHT + 16)
    else $error("%m: FIFO depth %0d below %0d beats in flight plus 16", DEPTH, IN_FLIGHT);
  end

  // FIFO room and the space signal
  assert_no_overflow :
  assert property (push |-> !fifo_full)
  else $error("%m: beat pushed into a full FIFO");

  assert_push_rule :
  assert property (push == (s_valid && act_out_enable))
  else $error("%m: push %0d with output enable %0d", push, act_out_enable);

  assert_space_ok_rule :
  assert property ($past(aresetn) |-> space_ok == (wr_space_ok && (!act_out_enable || room_reg)))
  else
    $error(
        "%m: space_ok %0d against wr_space_ok %0d and %0d entries free a cycle earlier",
        space_ok,
        wr_space_ok,
        $past(
            free
        )
    );

  assert_headroom :
  assert property (space_ok && act_out_enable |-> free >= FREE_NEEDED - 1)
  else $error("%m: space_ok with only %0d entries free", free);

  assert_enable_stable :
  assert property (in_frame_reg |-> $stable(act_out_enable))
  else $error("%m: output enable changed inside a frame");

  // Stream master rules
  assert_reset_quiet :
  assert property (disable iff (1'b0) !aresetn |=> !m_axis_video_tvalid)
  else $error("%m: tvalid high after a reset edge");

  assert_valid_held :
  assert property (m_axis_video_tvalid && !m_axis_video_tready |=> m_axis_video_tvalid && $stable(
      {m_axis_video_tdata, m_axis_video_tsof, m_axis_video_tlast}
  ))
  else $error("%m: beat withdrawn or changed before it was taken");

  assert_output_known :
  assert property (m_axis_video_tvalid |-> !$isunknown(
      {m_axis_video_tdata, m_axis_video_tsof, m_axis_video_tlast}
  ))
  else $error("%m: unknown output beat");

  assert_sof_first :
  assert property (take |-> m_axis_video_tsof == start_reg)
  else
    $error("%m: tuser %0d on a beat whose frame start flag is %0d", m_axis_video_tsof, start_reg);

  assert_eof_on_last :
  assert property (take_eof |-> m_axis_video_tlast)
  else $error("%m: frame end without tlast");

  // Frame events: written with every frame end, taken once per frame in order
  assert_written :
  assert property (out_frame_written == (s_valid && s_eof))
  else $error("%m: out_frame_written %0d against s_valid and s_eof", out_frame_written);

  assert_queue_bound :
  assert property (32'(queued) < QUEUE - 1)
  else $error("%m: %0d frames waiting to be taken", queued);

  assert_taken_order :
  assert property (out_frame_taken |-> front_valid)
  else $error("%m: out_frame_taken with no frame written");

  assert_taken_enabled :
  assert property (front_valid && front_enabled |-> out_frame_taken == take_eof)
  else $error("%m: taken pulse %0d for a frame whose end was taken %0d", out_frame_taken, take_eof);

  // A dropped frame is reported in the cycle in which every older frame is done
  assert_taken_dropped :
  assert property (front_valid && !front_enabled |-> out_frame_taken)
  else $error("%m: dropped frame not reported while it was the oldest");

  assert_tails_bound :
  assert property (tails != 2'd3)
  else $error("%m: more frame ends in the FIFO than slots");

  assert_tails_full :
  assert property (tails == 2'd2 && push && s_eof |-> take_eof)
  else $error("%m: frame end pushed with both slots taken");

  assert_lead_gate :
  assert property (lead != '0 |-> !take_eof)
  else $error("%m: frame end taken while older dropped frames are counted out");

  cover_full_headroom :
  cover property (push && free == FREE_NEEDED);

  cover_stalled_full :
  cover property (!m_axis_video_tready && m_axis_video_tvalid && !space_ok && act_out_enable);

  cover_drop_behind_tail :
  cover property (out_frame_written && !act_out_enable && tails != '0);

  cover_lead_release :
  cover property (lead > FRAMES_W'(1));

  cover_gated_eof :
  cover property (head_eof && lead != '0);

  cover_enable_off_frame :
  cover property (out_frame_taken && !front_enabled);

  cover_enable_toggle :
  cover property (act_out_enable != $past(act_out_enable));

endmodule

bind dpl_hdr_out dpl_hdr_out_checker #(
    .IN_FLIGHT(IN_FLIGHT),
    .DEPTH    (DEPTH),
    .MARGIN   (MARGIN),
    .COUNT_W  (COUNT_W),
    .FRAMES_W (FRAMES_W)
) u_out_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .act_out_enable     (act_out_enable),
    .wr_space_ok        (wr_space_ok),
    .s_valid            (s_valid),
    .s_eof              (s_eof),
    .m_axis_video_tvalid(m_axis_video_tvalid),
    .m_axis_video_tready(m_axis_video_tready),
    .m_axis_video_tdata (m_axis_video_tdata),
    .m_axis_video_tsof  (m_axis_video_tuser[0]),
    .m_axis_video_tlast (m_axis_video_tlast),
    .space_ok           (space_ok),
    .out_frame_written  (out_frame_written),
    .out_frame_taken    (out_frame_taken),
    .push               (push),
    .fifo_full          (u_fifo.full),
    .fifo_count         (fifo_count),
    .head_eof           (head_eof),
    .tails              (tails_reg),
    .lead               (lead_reg)
);
