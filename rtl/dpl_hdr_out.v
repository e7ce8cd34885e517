// HDR output FIFO and stream master

`include "dpl_hdr_defs.vh"

module dpl_hdr_out #(
    parameter IN_FLIGHT = 20,
    parameter DEPTH     = 64
) (
    input wire aclk,
    input wire aresetn,

    input wire act_out_enable,
    input wire wr_space_ok,

    // Beats from the update unit
    input wire                      s_valid,
    input wire                      s_sof,
    input wire                      s_eol,
    input wire                      s_eof,
    input wire [`DPL_HDR_OUT_W-1:0] s_pixels,

    // Video output
    output wire                      m_axis_video_tvalid,
    input  wire                      m_axis_video_tready,
    output wire [`DPL_HDR_OUT_W-1:0] m_axis_video_tdata,
    output wire [               0:0] m_axis_video_tuser,
    output wire                      m_axis_video_tlast,

    // Flow control and frame events
    output wire space_ok,
    output wire out_frame_written,
    output wire out_frame_taken
);

  localparam OUT_W = `DPL_HDR_OUT_W;

  // Headroom beyond the beats in flight: one entry because the room flag is a
  // register, and one because it is computed from the count before the push
  // of the same cycle lands
  localparam MARGIN = 2;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer SPACE_LIMIT = DEPTH - IN_FLIGHT - MARGIN;
  localparam [COUNT_W-1:0] SPACE_COUNT = SPACE_LIMIT[COUNT_W-1:0];

  // FIFO entry: pixels, start of frame, end of line, end of frame
  localparam ENTRY_SOF = OUT_W;
  localparam ENTRY_EOL = OUT_W + 1;
  localparam ENTRY_EOF = OUT_W + 2;
  localparam ENTRY_W = OUT_W + 3;

  // Frames whose last beat waits in the FIFO. A frame has at least 128 beats,
  // more than the FIFO holds, so one slot would do and the second is spare.
  localparam TAILS = 2;
  localparam TAIL_W = 2;
  localparam FRAMES_W = 16;
  localparam [TAIL_W-1:0] TAILS_NONE = 2'd0;

  wire                push;
  wire                take;
  wire                fifo_empty;
  wire [ COUNT_W-1:0] fifo_count;
  wire [ ENTRY_W-1:0] head;
  wire                head_eof;
  reg                 room_reg;

  wire                push_eof;
  wire                drop_eof;
  wire                take_eof;
  wire                drop_now;
  wire                release_lead;
  wire                queue_lead;
  reg  [  TAIL_W-1:0] tails_reg;
  reg                 oldest_reg;
  reg  [FRAMES_W-1:0] behind_reg   [0:TAILS-1];
  reg  [FRAMES_W-1:0] lead_reg;
  wire                newest;
  wire                opening;
  wire                joins_oldest;
  wire [FRAMES_W-1:0] freed;

  // Push the frame's beats while its output is on, else drop them
  assign push = s_valid && act_out_enable;

  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (push),
      .push_data({s_eof, s_eol, s_sof, s_pixels}),
      .full     (),
      .pop      (take),
      .pop_data (head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Room for every beat in flight
  always @(posedge aclk) begin
    if (!aresetn) begin
      room_reg <= 1'b0;
    end else begin
      room_reg <= (fifo_count <= SPACE_COUNT);
    end
  end

  assign space_ok = wr_space_ok && (!act_out_enable || room_reg);

  // Frame ends, pushed, dropped or taken
  assign head_eof = head[ENTRY_EOF];
  assign push_eof = push && s_eof;
  assign drop_eof = s_valid && !act_out_enable && s_eof;
  assign take_eof = take && head_eof;

  // A dropped frame with nothing older outstanding is taken at once. Other
  // dropped frames are counted behind the newest waiting frame, or in the lead
  // count once every frame before them has left.
  assign drop_now = drop_eof && (tails_reg == TAILS_NONE) && (lead_reg == {FRAMES_W{1'b0}});
  assign release_lead = (lead_reg != {FRAMES_W{1'b0}});
  assign queue_lead = drop_eof && (tails_reg == TAILS_NONE) && release_lead;
  assign newest = oldest_reg ^ (tails_reg == 2'd2);
  assign opening = oldest_reg ^ tails_reg[0];
  assign joins_oldest = drop_eof && (tails_reg == 2'd1);
  assign freed = behind_reg[oldest_reg] + {{(FRAMES_W - 1) {1'b0}}, joins_oldest};

  always @(posedge aclk) begin
    if (!aresetn) begin
      tails_reg     <= TAILS_NONE;
      oldest_reg    <= 1'b0;
      behind_reg[0] <= {FRAMES_W{1'b0}};
      behind_reg[1] <= {FRAMES_W{1'b0}};
      lead_reg      <= {FRAMES_W{1'b0}};
    end else begin
      tails_reg <= tails_reg + {1'b0, push_eof} - {1'b0, take_eof};

      // Count dropped frames behind the newest waiting frame
      if (drop_eof && (tails_reg != TAILS_NONE)) begin
        behind_reg[newest] <= behind_reg[newest] + 1'b1;
      end

      // Open a slot for a pushed frame end
      if (push_eof) begin
        behind_reg[opening] <= {FRAMES_W{1'b0}};
      end

      // Release the frames behind a taken frame end, one a cycle. A dropped
      // frame end that joins the lead count replaces the one released.
      if (take_eof) begin
        oldest_reg <= !oldest_reg;
        lead_reg   <= freed;
      end else if (release_lead && !queue_lead) begin
        lead_reg <= lead_reg - 1'b1;
      end
    end
  end

  // Stream master. A frame end waits while older dropped frames are still
  // being counted out, so the taken pulses stay in frame order.
  assign take = m_axis_video_tvalid && m_axis_video_tready;

  assign m_axis_video_tvalid = !fifo_empty && !(head_eof && release_lead);
  assign m_axis_video_tdata = head[OUT_W-1:0];
  assign m_axis_video_tuser = head[ENTRY_SOF];
  assign m_axis_video_tlast = head[ENTRY_EOL];

  // Frame events
  assign out_frame_written = s_valid && s_eof;
  assign out_frame_taken = take_eof || drop_now || release_lead;

endmodule
