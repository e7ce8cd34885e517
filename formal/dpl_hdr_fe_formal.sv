// Front end barrier proof harness

`include "dpl_hdr_defs.vh"

module dpl_hdr_fe_formal #(
    parameter int BEATS_W = 3,
    parameter int ROWS_W  = 2
) (
    input logic aclk,

    // Free choices of the environment
    input logic               reset_request,
    input logic               tvalid,
    input logic [        2:0] tuser,
    input logic               tlast,
    input logic               cfg_enable,
    input logic [BEATS_W-1:0] beats_request,
    input logic [ ROWS_W-1:0] rows_request,
    input logic [        2:0] expo_count,
    input logic               expo_counted,
    input logic [        1:0] expo_first,
    input logic               sync,
    input logic               restart,
    input logic [        1:0] ring,
    input logic               space_ok,
    input logic               state_ok,
    input logic               frame_written,
    input logic               wr_error
);

  localparam int X_W = `DPL_HDR_X_W;
  localparam int Y_W = `DPL_HDR_Y_W;

  logic                        init_reg = 1'b1;
  logic                        aresetn;

  logic                        tready;
  logic                        fe_sof_take;
  logic [  `DPL_HDR_ERR_W-1:0] fe_err;
  logic                        fe_tag_err;
  logic                        fe_idle;
  logic                        frame_start;
  logic [                 1:0] frame_expo;
  logic                        frame_restart;
  logic                        frame_pass;
  logic [                 1:0] frame_rd_buf;
  logic [                 1:0] frame_wr_buf;
  logic                        state_take;
  logic                        m_valid;
  logic                        m_sof;
  logic                        m_eol;
  logic                        m_eof;
  logic                        m_pad;
  logic [`DPL_HDR_CELLS_W-1:0] m_cells;

  // Reset in the first cycle, then whenever the environment asks
  always_ff @(posedge aclk) init_reg <= 1'b0;
  assign aresetn = !init_reg && !reset_request;

  // Free stream, settings and frame events, with a small geometry
  dpl_hdr_fe u_dut (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .s_axis_video_tvalid(tvalid),
      .s_axis_video_tready(tready),
      .s_axis_video_tdata (64'd0),
      .s_axis_video_tuser (tuser),
      .s_axis_video_tlast (tlast),
      .cfg_enable         (cfg_enable),
      .nxt_width          (X_W'({beats_request, 2'b00})),
      .nxt_height         (Y_W'(rows_request) + 1'b1),
      .nxt_expo_count     (expo_count),
      .nxt_expo_counted   (expo_counted),
      .nxt_expo_first     (expo_first),
      .nxt_sync           (sync),
      .nxt_restart        (restart),
      .nxt_ring           (ring),
      .act_bits           (2'd0),
      .act_clip           ('0),
      .act_black          ('0),
      .space_ok           (space_ok),
      .state_ok           (state_ok),
      .frame_written      (frame_written),
      .wr_error           (wr_error),
      .fe_sof_take        (fe_sof_take),
      .fe_err             (fe_err),
      .fe_tag_err         (fe_tag_err),
      .fe_idle            (fe_idle),
      .frame_start        (frame_start),
      .frame_expo         (frame_expo),
      .frame_restart      (frame_restart),
      .frame_pass         (frame_pass),
      .frame_rd_buf       (frame_rd_buf),
      .frame_wr_buf       (frame_wr_buf),
      .state_take         (state_take),
      .m_valid            (m_valid),
      .m_sof              (m_sof),
      .m_eol              (m_eol),
      .m_eof              (m_eof),
      .m_pad              (m_pad),
      .m_cells            (m_cells)
  );

  // Note a handled start of frame until frame_written
  logic pending_reg;
  logic handled_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      pending_reg <= 1'b0;
      handled_reg <= 1'b0;
    end else begin
      pending_reg <= fe_sof_take || (pending_reg && !frame_written);
      handled_reg <= handled_reg || fe_sof_take;
    end
  end

  // One start of frame between two frame_written pulses, and every beat
  // admitted with room and a state credit
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!fe_sof_take || !pending_reg);
      assert property (!state_take || (state_ok && space_ok));
      cover property (fe_sof_take && handled_reg);
      cover property (state_take && handled_reg && !frame_restart);
    end
  end

endmodule
