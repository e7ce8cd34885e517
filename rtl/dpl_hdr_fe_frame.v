// HDR frame tags

`include "dpl_hdr_defs.vh"

module dpl_hdr_fe_frame (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      cfg_enable,
    input  wire                      wr_error,
    input  wire                      sof_take,
    input  wire [`DPL_HDR_TAG_W-1:0] sof_tag,
    input  wire [               2:0] nxt_expo_count,
    input  wire                      nxt_expo_counted,
    input  wire [               1:0] nxt_expo_first,
    input  wire                      nxt_sync,
    input  wire                      nxt_restart,
    input  wire [               1:0] nxt_ring,
    output reg                       fe_tag_err,
    output reg                       frame_start,
    output reg  [               1:0] frame_expo,
    output reg                       frame_restart,
    output reg                       frame_pass,
    output reg  [               1:0] frame_rd_buf,
    output reg  [               1:0] frame_wr_buf
);

  localparam [1:0] EXPO_RESET = 2'd3;
  localparam [1:0] RING_THREE = 2'd3;

  // Exposures in the cycle, 1 to 4
  reg [2:0] count;

  always @(*) begin
    case (nxt_expo_count)
      3'd0:    count = 3'd1;
      3'd1:    count = 3'd1;
      3'd2:    count = 3'd2;
      3'd3:    count = 3'd3;
      default: count = 3'd4;
    endcase
  end

  // Pick the exposure index
  wire [1:0] counted_expo = nxt_sync ? nxt_expo_first : frame_expo + 1'b1;
  wire       counted_wraps = ({1'b0, counted_expo} >= count);
  wire       tag_bad = ({1'b0, sof_tag} >= count);
  wire [1:0] expo = nxt_expo_counted ? (counted_wraps ? 2'd0 : counted_expo) : sof_tag;
  wire       pass = !nxt_expo_counted && tag_bad;

  // Hold a restart from reset, a disable or a write error until a frame takes it
  reg        restart_pending_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      restart_pending_reg <= 1'b1;
    end else begin
      restart_pending_reg <= !cfg_enable || wr_error || (restart_pending_reg && !sof_take);
    end
  end

  wire       restart = restart_pending_reg || nxt_restart;

  // Step through the ring of state buffers
  wire [1:0] ring_last = (nxt_ring == RING_THREE) ? 2'd2 : 2'd1;
  wire [1:0] wr_buf = (restart || (frame_wr_buf >= ring_last)) ? 2'd0 : frame_wr_buf + 1'b1;

  // Register the tags of the frame being handled
  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_start   <= 1'b0;
      fe_tag_err    <= 1'b0;
      frame_expo    <= EXPO_RESET;
      frame_restart <= 1'b0;
      frame_pass    <= 1'b0;
      frame_rd_buf  <= 2'd0;
      frame_wr_buf  <= 2'd0;
    end else begin
      frame_start <= sof_take;
      fe_tag_err  <= sof_take && pass;
      if (sof_take) begin
        frame_expo    <= expo;
        frame_restart <= restart;
        frame_pass    <= pass;
        frame_rd_buf  <= frame_wr_buf;
        frame_wr_buf  <= wr_buf;
      end
    end
  end

endmodule
