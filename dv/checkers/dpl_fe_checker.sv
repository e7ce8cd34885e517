// Front-end checker

`include "dpl_defs.vh"

module dpl_fe_checker (
    input logic                             aclk,
    input logic                             aresetn,
    input logic                             s_axis_video_tvalid,
    input logic                             s_axis_video_tready,
    input logic [                     63:0] s_axis_video_tdata,
    input logic [                      0:0] s_axis_video_tuser,
    input logic                             s_axis_video_tlast,
    input logic                             cfg_enable,
    input logic                             in_valid,
    input logic                             in_ready,
    input logic                             in_user,
    // Widths are whole beats, so the two low bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [             `DPL_X_W-1:0] act_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             `DPL_Y_W-1:0] act_height,
    input logic                             fe_sof_accept,
    input logic                             fe_frame_start,
    input logic                             fe_idle,
    input logic                             frame_retired,
    input logic                             dma_entry_free,
    input logic                             space_ok,
    input logic                             seq_valid,
    input logic                             crop_in_valid,
    input logic                             crop_valid,
    input logic                             crop_fill_active,
    input logic                             window_flush_active,
    input logic                             line_pending_valid,
    input logic                             line_pending_load,
    input logic                             line_write,
    input logic                             act_dpc_static,
    input logic                             act_dpc_dynamic,
    input logic                             dpc_wr_en,
    input logic                             dpc_wr_bank,
    input logic                             match_start,
    input logic                             match_busy,
    input logic                             match_bank,
    input logic [                     12:0] match_entries,
    input logic                             match_fetch_on,
    input logic                             match_fetch,
    input logic                             match_landing,
    input logic                             match_write_back,
    input logic                             match_write_bank,
    input logic                             match_compare,
    input logic [                     12:0] match_left,
    input logic [                      1:0] match_head,
    input logic [                      2:0] match_held,
    input logic [                      3:0] match_take,
    input logic [                      2:0] match_taken,
    input logic                             match_retire,
    input logic [`DPL_LANES*`DPL_PIX_W-1:0] window_data,
    input logic [           `DPL_LANES-1:0] window_sat,
    input logic [           `DPL_LANES-1:0] window_defect,
    input logic [   5*8*(`DPL_PIX_W+3)-1:0] window_block,
    input logic                             m_valid,
    input logic                             m_sof,
    input logic                             m_eol,
    input logic                             m_eof,
    input logic [`DPL_LANES*`DPL_PIX_W-1:0] m_data,
    input logic [           `DPL_LANES-1:0] m_sat,
    input logic [           `DPL_LANES-1:0] m_pad
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;

  // Count frames between their start and their retirement
  logic [1:0] flight;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      flight <= 2'd0;
    end else begin
      flight <= flight + 2'(fe_frame_start) - 2'(frame_retired);
    end
  end

  // Track the output position
  logic [`DPL_X_W-3:0] out_col;
  logic [`DPL_Y_W-1:0] out_row;
  logic                out_open;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      out_col  <= '0;
      out_row  <= '0;
      out_open <= 1'b0;
    end else if (m_valid) begin
      if (m_eol) begin
        out_col <= '0;
        out_row <= m_eof ? '0 : out_row + 1'b1;
      end else begin
        out_col <= out_col + 1'b1;
      end
      out_open <= !m_eof;
    end
  end

  wire [`DPL_X_W-3:0] beat_last = act_width[`DPL_X_W-1:2] - 1'b1;
  wire [`DPL_Y_W-1:0] row_last = act_height - 1'b1;

  // Pad pixels carry value zero and no saturation
  logic [LANES*PIX_W-1:0] pad_mask;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pad_mask[lane*PIX_W+:PIX_W] = {PIX_W{m_pad[lane]}};
    end
  end

  // Entries of the frame's list, counted through the matcher
  localparam ENTRY_W = PIX_W + 3;
  localparam DPC_STAGES = 4;

  logic [12:0] list_entries;
  logic [12:0] consumed;
  logic [10:0] landed;
  logic [10:0] retired;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      list_entries <= '0;
      consumed <= '0;
      landed <= '0;
      retired <= '0;
    end else if (match_start) begin
      list_entries <= match_entries;
      consumed <= '0;
      landed <= '0;
      retired <= '0;
    end else begin
      consumed <= consumed + 13'(match_taken);
      landed   <= landed + 11'(match_landing);
      retired  <= retired + 11'(match_retire);
    end
  end

  // Entries the rule can take at this beat, and the window words they need
  wire  [            2:0] reachable = (match_left > 13'd4) ? 3'd4 : match_left[2:0];
  wire                    second_word_needed = ({1'b0, match_head} + reachable) > 3'd4;

  // Range of each lane's eight neighbors at the correction input
  logic [LANES*PIX_W-1:0] neighbor_min;
  logic [LANES*PIX_W-1:0] neighbor_max;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PIX_W-1:0] low;
      logic [PIX_W-1:0] high;
      low  = '1;
      high = '0;
      for (int row = 0; row < 5; row += 2) begin
        for (int column = 0; column < 5; column += 2) begin
          if (row != 2 || column != 2) begin
            logic [PIX_W-1:0] value;
            value = window_block[(row*2*LANES+lane+column)*ENTRY_W+:PIX_W];
            if (value < low) low = value;
            if (value > high) high = value;
          end
        end
      end
      neighbor_min[lane*PIX_W+:PIX_W] = low;
      neighbor_max[lane*PIX_W+:PIX_W] = high;
    end
  end

  // Delay the correction input to meet its output
  logic [LANES*PIX_W-1:0] center_delay[DPC_STAGES];
  logic [LANES*PIX_W-1:0] min_delay   [DPC_STAGES];
  logic [LANES*PIX_W-1:0] max_delay   [DPC_STAGES];
  logic [      LANES-1:0] sat_delay   [DPC_STAGES];
  logic [      LANES-1:0] defect_delay[DPC_STAGES];

  always_ff @(posedge aclk) begin
    center_delay[0] <= window_data;
    min_delay[0]    <= neighbor_min;
    max_delay[0]    <= neighbor_max;
    sat_delay[0]    <= window_sat;
    defect_delay[0] <= window_defect;
    for (int stage = 1; stage < DPC_STAGES; stage++) begin
      center_delay[stage] <= center_delay[stage-1];
      min_delay[stage]    <= min_delay[stage-1];
      max_delay[stage]    <= max_delay[stage-1];
      sat_delay[stage]    <= sat_delay[stage-1];
      defect_delay[stage] <= defect_delay[stage-1];
    end
  end

  wire [LANES*PIX_W-1:0] center_in = center_delay[DPC_STAGES-1];
  wire [LANES*PIX_W-1:0] min_in = min_delay[DPC_STAGES-1];
  wire [LANES*PIX_W-1:0] max_in = max_delay[DPC_STAGES-1];
  wire [      LANES-1:0] sat_in = sat_delay[DPC_STAGES-1];
  wire [      LANES-1:0] defect_in = defect_delay[DPC_STAGES-1];

  // Reset and input handshake
  a_ready_in_reset :
  assert property (@(posedge aclk) !aresetn |-> !s_axis_video_tready);

  a_input_stable :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_video_tvalid && !s_axis_video_tready |=> s_axis_video_tvalid &&
      $stable(
      s_axis_video_tdata
  ) && $stable(
      s_axis_video_tuser
  ) && $stable(
      s_axis_video_tlast
  ));

  // A start of frame is taken from the input register slice
  a_sof_accept :
  assert property (@(posedge aclk) disable iff (!aresetn)
      fe_sof_accept |-> in_valid && in_ready && in_user && cfg_enable);

  // Frame barrier and frame events
  a_sof_apart_from_start :
  assert property (@(posedge aclk) disable iff (!aresetn) !(fe_sof_accept && fe_frame_start));

  a_barrier :
  assert property (@(posedge aclk) disable iff (!aresetn) fe_frame_start |-> $past(
      flight == 2'd0 && dma_entry_free
  ));

  a_one_frame_in_flight :
  assert property (@(posedge aclk) disable iff (!aresetn) flight <= 2'd1);

  a_retire_in_flight :
  assert property (@(posedge aclk) disable iff (!aresetn) frame_retired |-> flight != 2'd0);

  a_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) fe_idle |-> flight == 2'd0 && !out_open);

  // Beats are created only with space downstream
  a_accept_with_space :
  assert property (@(posedge aclk) disable iff (!aresetn) seq_valid |-> $past(space_ok));

  a_pad_rows_with_space :
  assert property (@(posedge aclk) disable iff (!aresetn)
      crop_fill_active && !space_ok |=> !crop_valid);

  // The crop adds no beat beyond its input and its pad rows
  a_crop_one_for_one :
  assert property (@(posedge aclk) disable iff (!aresetn) crop_valid |-> $past(
      crop_in_valid || (crop_fill_active && space_ok)
  ));

  a_fill_without_input :
  assert property (@(posedge aclk) disable iff (!aresetn) crop_fill_active |-> !crop_in_valid);

  // No two sources meet in one cycle
  a_flush_alone :
  assert property (@(posedge aclk) disable iff (!aresetn) window_flush_active |-> !crop_valid);

  a_line_write_in_time :
  assert property (@(posedge aclk) disable iff (!aresetn)
      line_pending_load |-> !line_pending_valid || line_write);

  // Output framing
  a_sof_first :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> m_sof == (out_col == '0 && out_row == '0));

  a_eol_last_beat :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> m_eol == (out_col == beat_last));

  a_eof_last_row :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> m_eof == (m_eol && out_row == row_last));

  // List writes never reach the bank that a walk reads, so no fetch shares a
  // port with them. The walk of the frame started last ends when that frame
  // retires, and a pending commit can then make its bank writable.
  a_list_write_spaced :
  assert property (@(posedge aclk) disable iff (!aresetn) dpc_wr_en |=> !dpc_wr_en);

  a_list_write_idle_bank :
  assert property (@(posedge aclk) disable iff (!aresetn)
      match_fetch_on && flight != 2'd0 |-> !(dpc_wr_en && dpc_wr_bank == match_bank) &&
      !(match_write_back && match_write_bank == match_bank));

  a_list_write_no_fetch :
  assert property (@(posedge aclk) disable iff (!aresetn)
      match_fetch |-> !(dpc_wr_en && dpc_wr_bank == match_bank) &&
      !(match_write_back && match_write_bank == match_bank));

  // A walk starts once the previous frame's last beat is compared
  a_walk_apart :
  assert property (@(posedge aclk) disable iff (!aresetn) match_start |-> !match_busy);

  // The prefetch starts two cycles after the frame's first beat
  a_fetch_after_start :
  assert property (@(posedge aclk) disable iff (!aresetn) match_fetch |-> !match_start && !$past(
      match_start
  ));

  // The window holds every entry the rule can take, so it never underflows
  a_prefetch_ready :
  assert property (@(posedge aclk) disable iff (!aresetn)
      match_compare && match_left != '0 |-> match_held > {2'b00, second_word_needed});

  a_words_accounted :
  assert property (@(posedge aclk) disable iff (!aresetn)
      !match_start |-> 11'(match_held) + retired == landed && match_held <= 3'd4);

  // Entries leave in list order, at most four a beat, none twice
  a_take_prefix :
  assert property (@(posedge aclk) disable iff (!aresetn)
      match_take inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_take_at_most_four :
  assert property (@(posedge aclk) disable iff (!aresetn)
      match_taken <= 3'd4 && 13'(match_taken) <= match_left);

  a_take_only_at_beats :
  assert property (@(posedge aclk) disable iff (!aresetn) !match_compare |-> match_taken == '0);

  a_entries_accounted :
  assert property (@(posedge aclk) disable iff (!aresetn) !match_start && !$past(
      match_start
  ) |-> consumed + match_left == list_entries);

  a_head_in_order :
  assert property (@(posedge aclk) disable iff (!aresetn) !match_start && !$past(
      match_start
  ) |-> match_head == consumed[1:0]);

  // Correction off passes the window's center unchanged
  a_correction_off :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid && !act_dpc_static && !act_dpc_dynamic |-> m_data == center_in && m_sat == sat_in);

  // A replaced pixel lies within its neighbors' range, and only a listed
  // pixel changes while detection is off or the pixel is saturated
  for (genvar lane = 0; lane < LANES; lane++) begin : g_dpc_lane
    wire [PIX_W-1:0] out_value = m_data[lane*PIX_W+:PIX_W];
    wire changed = out_value != center_in[lane*PIX_W+:PIX_W];

    a_replaced_in_range :
    assert property (@(posedge aclk) disable iff (!aresetn)
        m_valid && changed |-> out_value >= min_in[lane*PIX_W+:PIX_W] &&
        out_value <= max_in[lane*PIX_W+:PIX_W]);

    a_changed_listed :
    assert property (@(posedge aclk) disable iff (!aresetn)
        m_valid && changed && (!act_dpc_dynamic || sat_in[lane]) |->
        act_dpc_static && defect_in[lane]);
  end

  a_pad_zero :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_valid |-> (m_data & pad_mask) == '0 && (m_sat & m_pad) == '0);

endmodule

bind dpl_fe dpl_fe_checker u_fe_checker (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .s_axis_video_tdata (s_axis_video_tdata),
    .s_axis_video_tuser (s_axis_video_tuser),
    .s_axis_video_tlast (s_axis_video_tlast),
    .cfg_enable         (cfg_enable),
    .in_valid           (in_valid),
    .in_ready           (in_ready),
    .in_user            (in_user),
    .act_width          (act_width),
    .act_height         (act_height),
    .fe_sof_accept      (fe_sof_accept),
    .fe_frame_start     (fe_frame_start),
    .fe_idle            (fe_idle),
    .frame_retired      (frame_retired),
    .dma_entry_free     (dma_entry_free),
    .space_ok           (space_ok),
    .seq_valid          (seq_valid),
    .crop_in_valid      (aligned_valid),
    .crop_valid         (crop_valid),
    .crop_fill_active   (u_crop.fill_reg),
    .window_flush_active(u_window.flush_reg),
    .line_pending_valid (u_window.pending_valid_reg),
    .line_pending_load  (u_window.v1_reg && u_window.odd1_reg && !u_window.flops1_reg),
    .line_write         (u_window.sram_write),
    .act_dpc_static     (act_dpc_static),
    .act_dpc_dynamic    (act_dpc_dynamic),
    .dpc_wr_en          (dpc_wr_en),
    .dpc_wr_bank        (dpc_wr_bank),
    .match_start        (u_match.frame_start),
    .match_busy         (u_match.beat_valid_reg != '0 || u_match.compare_reg),
    .match_bank         (u_match.bank_reg),
    .match_entries      (u_match.entries),
    .match_fetch_on     (u_match.fetch_on_reg),
    .match_fetch        (u_match.fetch),
    .match_landing      (u_match.landing_reg),
    .match_write_back   (u_match.write_back_reg),
    .match_write_bank   (u_match.write_bank_reg),
    .match_compare      (u_match.compare_reg),
    .match_left         (u_match.left_reg),
    .match_head         (u_match.head_reg),
    .match_held         (u_match.held_reg),
    .match_take         (u_match.take),
    .match_taken        (u_match.taken),
    .match_retire       (u_match.retire),
    .window_data        (window_data),
    .window_sat         (window_sat),
    .window_defect      (window_defect),
    .window_block       (window_block),
    .m_valid            (m_valid),
    .m_sof              (m_sof),
    .m_eol              (m_eol),
    .m_eof              (m_eof),
    .m_data             (m_data),
    .m_sat              (m_sat),
    .m_pad              (m_pad)
);
