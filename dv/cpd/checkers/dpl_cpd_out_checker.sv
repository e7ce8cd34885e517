// Color-polarization output checker

`include "dpl_cpd_defs.vh"

module dpl_cpd_out_checker #(
    parameter int IN_FLIGHT = 18,
    parameter int DEPTH     = 64,
    parameter int MARGIN    = 2,
    parameter int COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic aclk,
    input logic aresetn,
    input logic act_mode,

    input logic s_valid,
    input logic s_sof,
    input logic s_eol,
    input logic s_eof,

    input logic                       m_axis_stokes_tvalid,
    input logic                       m_axis_stokes_tready,
    input logic [`DPL_CPD_KEEP_W-1:0] m_axis_stokes_tkeep,
    input logic                       m_axis_stokes_tsof,
    input logic                       m_axis_stokes_tlast,

    input logic space_ok,
    input logic frame_written,
    input logic frame_done,
    input logic out_empty,

    // Packer and FIFO state
    input logic               push,
    input logic [        1:0] push_last,
    input logic               push_eof,
    input logic [        1:0] fill,
    input logic               fifo_full,
    input logic [COUNT_W-1:0] fifo_count
);

  localparam int LANES = `DPL_CPD_LANES;
  localparam int KEEP_PIX_W = `DPL_CPD_OUT_PIX_W / 8;
  localparam int UPSTREAM = IN_FLIGHT - `DPL_CPD_PACK_LATENCY;

  // Cycles from the input beat that finishes an output beat to its push
  localparam int PUSH_LATENCY = 1;
  localparam int AGE_W = $clog2(UPSTREAM + 2);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(UPSTREAM + 1);
  localparam logic [AGE_W-1:0] AGE_ALLOWED = AGE_W'(UPSTREAM);
  localparam logic [2:0] HELD_LAST = 3'(LANES - 1);
  localparam logic [COUNT_W-1:0] COUNT_HIGH = COUNT_W'(DEPTH - 1);
  localparam int FRAMES_W = COUNT_W + 1;

  logic                take;
  logic                superpixel;
  logic                finish;
  logic [         1:0] finish_last;
  logic [         2:0] held_reg;
  logic [   AGE_W-1:0] ok_age_reg;
  logic [FRAMES_W-1:0] open_reg;
  logic                out_frame_reg;
  logic                keep_contiguous;
  int                  free;

  assign take = m_axis_stokes_tvalid && m_axis_stokes_tready;
  assign superpixel = (act_mode == `DPL_CPD_MODE_SUPER);
  assign free = DEPTH - int'(fifo_count);

  // Count pixels of the unfinished beat
  assign finish = s_valid && (!superpixel || held_reg == HELD_LAST || s_eol || s_eof);
  assign finish_last = superpixel ? held_reg[1:0] : 2'(LANES - 1);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      held_reg <= '0;
    end else if (s_valid) begin
      held_reg <= finish ? '0 : held_reg + 1'b1;
    end
  end

  // Count cycles since space_ok was last high
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      ok_age_reg <= AGE_LIMIT;
    end else if (space_ok) begin
      ok_age_reg <= AGE_W'(1);
    end else if (ok_age_reg != AGE_LIMIT) begin
      ok_age_reg <= ok_age_reg + 1'b1;
    end
  end

  // Count frames written and not yet done, and whether the output is inside one
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      open_reg      <= '0;
      out_frame_reg <= 1'b0;
    end else begin
      open_reg <= open_reg + FRAMES_W'(frame_written) - FRAMES_W'(frame_done);
      if (frame_done) begin
        out_frame_reg <= 1'b0;
      end else if (take && m_axis_stokes_tsof) begin
        out_frame_reg <= 1'b1;
      end
    end
  end

  // Pixels of a beat fill positions from 0 upward
  always_comb begin
    keep_contiguous = 1'b0;
    for (int count = 1; count <= LANES; count++) begin
      if (m_axis_stokes_tkeep == ({`DPL_CPD_KEEP_W{1'b1}} >> ((LANES - count) * KEEP_PIX_W))) begin
        keep_contiguous = 1'b1;
      end
    end
  end

`ifdef FORMAL

  // Immediate forms for the proof
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!push || !fifo_full);
      assert property (!space_ok || free >= IN_FLIGHT + MARGIN - 1);
      assert property (32'(fill) == 32'(held_reg));
      assert property (!out_empty || !m_axis_stokes_tvalid);
      cover property (push && fifo_count == COUNT_HIGH);
    end
  end

`ifdef FORMAL_BOUNDED

  // End-of-frame bits held in the FIFO, which the proof checks to a depth
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!frame_done || open_reg != '0);
    end
  end

`endif

`else

  // Budget of the flight headroom
  initial begin
    assert_pack_budget :
    assert (`DPL_CPD_PACK_LATENCY >= PUSH_LATENCY)
    else
      $error("%m: packing latency %0d counted for %0d cycles", PUSH_LATENCY, `DPL_CPD_PACK_LATENCY);

    assert_depth_budget :
    assert (DEPTH > IN_FLIGHT + MARGIN)
    else $error("%m: FIFO depth %0d leaves no room past %0d beats in flight", DEPTH, IN_FLIGHT);
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // FIFO room
  assert_no_overflow :
  assert property (push |-> !fifo_full)
  else $error("%m: beat pushed into a full FIFO");

  assert_space_ok_reset :
  assert property (disable iff (1'b0) !aresetn |=> !space_ok)
  else $error("%m: space_ok high after a reset edge");

  assert_space_ok_rule :
  assert property ($past(aresetn) |-> space_ok == ($past(free) >= IN_FLIGHT + MARGIN))
  else $error("%m: space_ok %0d with %0d entries free a cycle earlier", space_ok, $past(free));

  assert_headroom :
  assert property (space_ok |-> free >= IN_FLIGHT + MARGIN - 1)
  else $error("%m: space_ok with only %0d entries free", free);

  // Every input beat was admitted under space_ok at most the upstream depth earlier
  assert_input_credit :
  assert property (s_valid |-> space_ok || ok_age_reg <= AGE_ALLOWED)
  else $error("%m: input beat %0d cycles after space_ok, upstream depth %0d", ok_age_reg, UPSTREAM);

  // Packer count
  assert_fill_count :
  assert property (32'(fill) == 32'(held_reg))
  else $error("%m: packer holds %0d pixels, %0d collected", fill, held_reg);

  assert_fill_bound :
  assert property (held_reg <= HELD_LAST)
  else $error("%m: %0d pixels held in an unfinished beat", held_reg);

  assert_sof_empty :
  assert property (s_valid && s_sof |-> held_reg == '0)
  else $error("%m: frame starts with %0d pixels in the packer", held_reg);

  assert_mode_stable :
  assert property (held_reg != '0 |-> $stable(act_mode))
  else $error("%m: mode changed with a beat half packed");

  assert_push_latency :
  assert property (finish |-> ##PUSH_LATENCY push && push_last == $past(finish_last, PUSH_LATENCY))
  else $error("%m: finished beat not pushed %0d cycles later with its pixel count", PUSH_LATENCY);

  assert_push_finished :
  assert property (push |-> $past(finish, PUSH_LATENCY))
  else $error("%m: beat pushed with no finished input");

  // Frame events
  assert_written_at_eof :
  assert property (frame_written == (push && push_eof))
  else $error("%m: frame_written %0d against the pushed eof bit", frame_written);

  assert_written_latency :
  assert property (s_valid && s_eof |-> ##PUSH_LATENCY frame_written)
  else $error("%m: end of frame not written %0d cycles later", PUSH_LATENCY);

  assert_done_after_written :
  assert property (frame_done |-> open_reg != '0)
  else $error("%m: frame_done with no frame written");

  assert_done_taken :
  assert property (frame_done |-> take && m_axis_stokes_tlast)
  else $error("%m: frame_done without a taken end-of-line beat");

  assert_done_in_frame :
  assert property (frame_done |-> out_frame_reg || m_axis_stokes_tsof)
  else $error("%m: frame_done outside a frame");

  assert_sof_after_done :
  assert property (take && m_axis_stokes_tsof |-> !out_frame_reg)
  else $error("%m: new frame on the output before the previous one was done");

  // Output beats
  assert_keep_contiguous :
  assert property (m_axis_stokes_tvalid |-> keep_contiguous)
  else $error("%m: tkeep %h not contiguous from pixel 0", m_axis_stokes_tkeep);

  assert_empty_quiet :
  assert property (out_empty |-> !m_axis_stokes_tvalid && !push && held_reg == '0)
  else $error("%m: out_empty while a beat is held");

  cover_full_headroom :
  cover property (push && fifo_count == COUNT_HIGH);

  cover_partial_beat :
  cover property (take && m_axis_stokes_tlast && !m_axis_stokes_tkeep[`DPL_CPD_KEEP_W-1]);

  cover_done_stalled :
  cover property (frame_done && open_reg[FRAMES_W-1:1] != '0);

`endif

endmodule

bind dpl_cpd_out dpl_cpd_out_checker #(
    .IN_FLIGHT(IN_FLIGHT),
    .DEPTH    (DEPTH),
    .MARGIN   (MARGIN),
    .COUNT_W  (COUNT_W)
) u_out_checker (
    .aclk                (aclk),
    .aresetn             (aresetn),
    .act_mode            (act_mode),
    .s_valid             (s_valid),
    .s_sof               (s_sof),
    .s_eol               (s_eol),
    .s_eof               (s_eof),
    .m_axis_stokes_tvalid(m_axis_stokes_tvalid),
    .m_axis_stokes_tready(m_axis_stokes_tready),
    .m_axis_stokes_tkeep (m_axis_stokes_tkeep),
    .m_axis_stokes_tsof  (m_axis_stokes_tuser[0]),
    .m_axis_stokes_tlast (m_axis_stokes_tlast),
    .space_ok            (space_ok),
    .frame_written       (frame_written),
    .frame_done          (frame_done),
    .out_empty           (out_empty),
    .push                (push_reg),
    .push_last           (last_reg),
    .push_eof            (eof_reg),
    .fill                (fill_reg),
    .fifo_full           (u_fifo.full),
    .fifo_count          (fifo_count)
);
