// Test plan cover points

`include "dpl_defs.vh"
`include "dpl_regs.vh"

module dpl_cover (
    input wire                               aclk,
    input wire                               aresetn,
    input wire                               s_axis_video_tvalid,
    input wire                               s_axis_video_tready,
    input wire [                0:0]         s_axis_video_tuser,
    input wire                               s_axis_video_tlast,
    input wire                               m_axi_awvalid,
    input wire                               m_axi_awready,
    input wire [     `DPL_ADDR_W-1:0]        m_axi_awaddr,
    input wire [                7:0]         m_axi_awlen,
    input wire                               m_axi_wvalid,
    input wire                               m_axi_wready,
    input wire [  `DPL_BUS_BYTES-1:0]        m_axi_wstrb,
    input wire                               m_axi_wlast,
    input wire                               m_axi_bvalid,
    input wire                               m_axi_bready,
    input wire [                1:0]         m_axi_bresp,
    input wire                               s_axil_awvalid,
    input wire                               s_axil_awready,
    input wire [`DPL_AXIL_ADDR_W-1:0]        s_axil_awaddr,
    input wire                               s_axil_wvalid,
    input wire                               s_axil_wready,
    input wire [               31:0]         s_axil_wdata,
    input wire                               s_axil_bvalid,
    input wire                               s_axil_bready,
    input wire                               s_axil_arvalid,
    input wire                               s_axil_arready,
    input wire [`DPL_AXIL_ADDR_W-1:0]        s_axil_araddr,
    input wire                               irq,
    input wire                               cfg_enable,
    input wire [        `DPL_X_W-1:0]        act_width,
    input wire [        `DPL_Y_W-1:0]        act_height,
    input wire [        `DPL_X_W-1:0]        act_x0,
    input wire [        `DPL_Y_W-2:0]        act_y0,
    input wire [                1:0]         act_bits,
    input wire [                7:0]         act_layout,
    input wire [                1:0]         act_dms,
    input wire                               act_half,
    input wire                               act_cal_bypass,
    input wire                               fe_frame_start,
    input wire [                5:0]         fe_err,
    input wire                               space_ok,
    input wire                               dma_frame_done,
    input wire [                1:0]         dma_done_slot,
    input wire                               map_frame_end,
    input wire                               dpc_wr_en,
    input wire                               cal_wr_en,
    input wire                               tone_wr_en,
    input wire                               sts_release,
    input wire                               sts_published,
    input wire                               sts_overrun,
    input wire                               dms_valid,
    input wire                               dms_sof,
    input wire [      `DPL_LANES-1:0]        dms_mask,
    input wire                               pol_valid,
    input wire [      `DPL_LANES-1:0]        pol_mask,
    input wire [`DPL_LANES*`DPL_AOLP_W-1:0]  pol_aolp,
    input wire [      `DPL_LANES-1:0]        pol_sat,
    input wire [      `DPL_LANES-1:0]        pol_pad,
    input wire [      `DPL_LANES-1:0]        pol_clamp,
    input wire [      `DPL_LANES-1:0]        pol_floor,
    input wire                               fe_sof_accept,
    input wire                               reg_wr_en,
    input wire [               31:0]         reg_wr_offset,
    input wire [               31:0]         reg_wr_data,
    input wire [                3:0]         reg_wr_strb,
    input wire                               reg_wr_reject,
    input wire                               reg_pending,
    input wire [                3:0]         reg_irq_set,
    input wire                               reg_table_waiting,
    input wire                               sts_frame_done,
    input wire                               reg_write_held,
    input wire [                2:0]         reg_table_request,
    input wire [                2:0]         reg_table_busy,
    input wire                               dma_err,
    input wire [                6:1]         reg_err_geom,
    input wire                               reg_err_dma,
    input wire                               reg_err_table
);

  localparam LANES = `DPL_LANES;
  localparam BEAT_BYTES = `DPL_BUS_BYTES;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire b_error = b_fire && m_axi_bresp[1];
  wire [`DPL_ADDR_W-1:0] aw_end = m_axi_awaddr + (`DPL_ADDR_W'(m_axi_awlen) + 1) * BEAT_BYTES;

  // Count bursts in flight at the port
  logic [5:0] outstanding;
  always_ff @(posedge aclk) begin
    if (!aresetn) outstanding <= '0;
    else outstanding <= outstanding + 6'(aw_fire) - 6'(b_fire);
  end

  // Count frames between the front end and the end of the color map
  logic [2:0] frames_open;
  always_ff @(posedge aclk) begin
    if (!aresetn) frames_open <= '0;
    else frames_open <= frames_open + 3'(fe_frame_start) - 3'(map_frame_end);
  end

  // Track the input line at the port
  // Count at the port, because the front end's output runs two lines behind its input.
  wire video_fire = s_axis_video_tvalid && s_axis_video_tready;
  logic [`DPL_Y_W-1:0] input_line;
  always_ff @(posedge aclk) begin
    if (!aresetn) input_line <= '0;
    else if (video_fire) begin
      if (s_axis_video_tuser[0]) input_line <= s_axis_video_tlast ? `DPL_Y_W'(1) : '0;
      else if (s_axis_video_tlast) input_line <= input_line + 1'b1;
    end
  end
  wire input_last_line = frames_open != 0 && input_line == act_height - 1'b1;

  // Decode register writes at their response
  logic [`DPL_AXIL_ADDR_W-1:0] axil_write_address;
  logic [31:0] axil_write_data;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      axil_write_address <= '0;
      axil_write_data <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) axil_write_address <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) axil_write_data <= s_axil_wdata;
    end
  end
  wire commit_write = s_axil_bvalid && s_axil_bready && axil_write_address == `DPL_REG_COMMIT
                      && axil_write_data[`DPL_REG_COMMIT_GO_BIT];

  // Remember events that a later cover point needs
  logic early_sof_seen;
  logic slot_two_done;
  logic slot_wrapped;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      early_sof_seen <= 1'b0;
      slot_two_done <= 1'b0;
      slot_wrapped <= 1'b0;
    end else begin
      if (fe_err[`DPL_ERR_EARLY_SOF-1]) early_sof_seen <= 1'b1;
      if (dma_frame_done && dma_done_slot == 2'd2) slot_two_done <= 1'b1;
      if (dma_frame_done && dma_done_slot == 2'd0 && slot_two_done) slot_wrapped <= 1'b1;
    end
  end

  // Flag a burst cut by a 4 KB boundary
  // Judge the cut from the burst's own address and length, because a commit can change the plane
  // registers while bursts of the previous frame still wait. A line that ends exactly on the
  // boundary with a short burst is counted too.
  wire split_4k = aw_fire && m_axi_awlen < 8'd15 && aw_end[11:0] == 12'd0;

  // Collect per-lane pixel events
  logic aolp_low;
  logic aolp_high;
  always_comb begin
    aolp_low = 1'b0;
    aolp_high = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pol_mask[lane] && !pol_pad[lane] && !pol_floor[lane]) begin
        if (pol_aolp[lane*`DPL_AOLP_W+:`DPL_AOLP_W] < 16'h0100) aolp_low = 1'b1;
        if (pol_aolp[lane*`DPL_AOLP_W+:`DPL_AOLP_W] >= 16'hFF00
            && pol_aolp[lane*`DPL_AOLP_W+:`DPL_AOLP_W] != `DPL_AOLP16_INVALID)
          aolp_high = 1'b1;
      end
    end
  end

  // Register writes in their own cycle, against a start of frame
  // Keep only the bytes whose strobe is set, because a write leaves the others unchanged.
  wire [31:0] reg_wr_kept = reg_wr_data & {{8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}},
                                           {8{reg_wr_strb[0]}}};
  wire low_write = reg_wr_en && reg_wr_strb[0];
  wire commit_acts = low_write && reg_wr_offset == `DPL_REG_COMMIT && reg_wr_data[`DPL_REG_COMMIT_GO_BIT];
  wire bank_write = reg_wr_en && (reg_wr_offset == `DPL_REG_CAL || reg_wr_offset == `DPL_REG_DPC
                                  || reg_wr_offset == `DPL_REG_MAP);
  wire disable_write = low_write && reg_wr_offset == `DPL_REG_CTRL && !reg_wr_data[`DPL_REG_CTRL_ENABLE_BIT];
  wire [3:0] irq_clear = (reg_wr_en && reg_wr_offset == `DPL_REG_IRQ_STATUS) ? reg_wr_kept[3:0] : 4'b0000;

  // A read samples its register in the cycle after its address transfer
  logic read_sample;
  logic [`DPL_AXIL_ADDR_W-1:0] read_address;
  always_ff @(posedge aclk) begin
    if (!aresetn) read_sample <= 1'b0;
    else read_sample <= s_axil_arvalid && s_axil_arready;
    if (s_axil_arvalid && s_axil_arready) read_address <= s_axil_araddr;
  end

  // Sample the active set at the demosaic's first beat, after the frame has loaded it
  wire frame_out = dms_valid && dms_sof;

  default clocking @(posedge aclk); endclocking
  default disable iff (!aresetn);

  // Geometry error codes
  c_geom_short_line : cover property (fe_err[`DPL_ERR_SHORT_LINE-1]);
  c_geom_long_line : cover property (fe_err[`DPL_ERR_LONG_LINE-1]);
  c_geom_missing_eol : cover property (fe_err[`DPL_ERR_MISSING_EOL-1]);
  c_geom_early_sof : cover property (fe_err[`DPL_ERR_EARLY_SOF-1]);
  c_geom_extra_lines : cover property (fe_err[`DPL_ERR_EXTRA_LINES-1]);
  c_geom_no_sof : cover property (fe_err[`DPL_ERR_NO_SOF-1]);
  c_early_sof_error_response : cover property (early_sof_seen && b_error);

  // Demosaic modes and output geometry
  c_dms_bilinear : cover property (frame_out && act_dms == `DPL_DMS_BILINEAR);
  c_dms_edge : cover property (frame_out && act_dms == `DPL_DMS_EDGE);
  c_dms_super_full : cover property (frame_out && act_dms == `DPL_DMS_SUPER && !act_half);
  c_dms_super_half : cover property (frame_out && act_dms == `DPL_DMS_SUPER && act_half);
  c_half_two_lanes : cover property (dms_valid && dms_mask == 4'b0011);
  c_bits_8 : cover property (frame_out && act_bits == `DPL_BITS_8);
  c_bits_10 : cover property (frame_out && act_bits == `DPL_BITS_10);
  c_bits_12 : cover property (frame_out && act_bits == `DPL_BITS_12);
  c_odd_beats : cover property (frame_out && act_width[2]);
  c_max_width : cover property (frame_out && act_width == 13'd5376);
  c_max_height : cover property (frame_out && act_height == 14'd8192);
  c_cal_grid : cover property (frame_out && !act_cal_bypass);

  // Odd ROI origin on each of the 24 layouts, in the order of FORMAT.LAYOUT cells (0,0), (0,1), (1,0), (1,1)
  // Write each one out, because Verilator counts a cover point inside a generate loop once for all iterations.
  wire odd_roi_frame = frame_out && (act_x0[0] || act_y0[0]);
  c_odd_roi_layout_00 : cover property (odd_roi_frame && act_layout == 8'hE4);  // 0,45,90,135
  c_odd_roi_layout_01 : cover property (odd_roi_frame && act_layout == 8'hB4);  // 0,45,135,90
  c_odd_roi_layout_02 : cover property (odd_roi_frame && act_layout == 8'hD8);  // 0,90,45,135
  c_odd_roi_layout_03 : cover property (odd_roi_frame && act_layout == 8'h78);  // 0,90,135,45
  c_odd_roi_layout_04 : cover property (odd_roi_frame && act_layout == 8'h9C);  // 0,135,45,90
  c_odd_roi_layout_05 : cover property (odd_roi_frame && act_layout == 8'h6C);  // 0,135,90,45
  c_odd_roi_layout_06 : cover property (odd_roi_frame && act_layout == 8'hE1);  // 45,0,90,135
  c_odd_roi_layout_07 : cover property (odd_roi_frame && act_layout == 8'hB1);  // 45,0,135,90
  c_odd_roi_layout_08 : cover property (odd_roi_frame && act_layout == 8'hC9);  // 45,90,0,135
  c_odd_roi_layout_09 : cover property (odd_roi_frame && act_layout == 8'h39);  // 45,90,135,0
  c_odd_roi_layout_10 : cover property (odd_roi_frame && act_layout == 8'h8D);  // 45,135,0,90
  c_odd_roi_layout_11 : cover property (odd_roi_frame && act_layout == 8'h2D);  // 45,135,90,0
  c_odd_roi_layout_12 : cover property (odd_roi_frame && act_layout == 8'hD2);  // 90,0,45,135
  c_odd_roi_layout_13 : cover property (odd_roi_frame && act_layout == 8'h72);  // 90,0,135,45
  c_odd_roi_layout_14 : cover property (odd_roi_frame && act_layout == 8'hC6);  // 90,45,0,135
  c_odd_roi_layout_15 : cover property (odd_roi_frame && act_layout == 8'h36);  // 90,45,135,0
  c_odd_roi_layout_16 : cover property (odd_roi_frame && act_layout == 8'h4E);  // 90,135,0,45
  c_odd_roi_layout_17 : cover property (odd_roi_frame && act_layout == 8'h1E);  // 90,135,45,0
  c_odd_roi_layout_18 : cover property (odd_roi_frame && act_layout == 8'h93);  // 135,0,45,90
  c_odd_roi_layout_19 : cover property (odd_roi_frame && act_layout == 8'h63);  // 135,0,90,45
  c_odd_roi_layout_20 : cover property (odd_roi_frame && act_layout == 8'h87);  // 135,45,0,90
  c_odd_roi_layout_21 : cover property (odd_roi_frame && act_layout == 8'h27);  // 135,45,90,0
  c_odd_roi_layout_22 : cover property (odd_roi_frame && act_layout == 8'h4B);  // 135,90,0,45
  c_odd_roi_layout_23 : cover property (odd_roi_frame && act_layout == 8'h1B);  // 135,90,45,0

  // Pixel flags and angle range
  c_dolp_clamp : cover property (pol_valid && |(pol_clamp & pol_mask));
  c_below_floor : cover property (pol_valid && |(pol_floor & pol_mask & ~pol_pad));
  c_pad_pixel : cover property (pol_valid && |(pol_pad & pol_mask));
  c_saturated : cover property (pol_valid && |(pol_sat & pol_mask));
  c_aolp_near_0 : cover property (pol_valid && aolp_low);
  c_aolp_near_180 : cover property (pol_valid && aolp_high);

  // Write DMA
  c_fifo_space_low : cover property ($fell(space_ok));
  c_outstanding_16 : cover property (outstanding == 6'd16);
  c_split_4k : cover property (split_4k);
  c_partial_strobes : cover property (m_axi_wvalid && m_axi_wready && m_axi_wlast && !(&m_axi_wstrb));
  c_error_response : cover property (b_error);
  c_ring_wrap : cover property (slot_wrapped && dma_frame_done);

  // Configuration, tables and control
  c_commit_last_line : cover property (commit_write && input_last_line);
  c_cal_write_in_frame : cover property (cal_wr_en && frames_open != 0);
  c_tone_write_in_frame : cover property (tone_wr_en && frames_open != 0);
  c_defect_write_in_frame : cover property (dpc_wr_en && frames_open != 0);
  c_disable_in_frame : cover property ($fell(cfg_enable) && frames_open != 0);
  c_table_write_dropped : cover property (reg_wr_reject);
  c_commit_at_sof : cover property (commit_acts && fe_sof_accept);
  c_bank_write_pending : cover property (bank_write && reg_pending);
  c_bank_write_pending_at_sof : cover property (bank_write && reg_pending && fe_sof_accept);
  c_disable_at_sof : cover property (disable_write && cfg_enable && fe_sof_accept);
  c_table_write_at_sof : cover property (reg_table_waiting && fe_sof_accept);
  c_irq_clear_at_event : cover property (|(irq_clear & reg_irq_set & ~4'(`DPL_REG_IRQ_GEOM_ERR))
                                         || ($past(irq_clear[`DPL_REG_IRQ_GEOM_ERR_BIT]) && |fe_err));
  c_status_read_at_sof : cover property (read_sample && read_address == `DPL_REG_STATUS && fe_sof_accept);
  c_read_write_one_register : cover property (read_sample && reg_wr_en
                                              && 32'(read_address) == reg_wr_offset);
  c_reset_in_flight : cover property (@(posedge aclk) disable iff (1'b0) !aresetn && outstanding != 0);
  c_irq : cover property ($rose(irq));
  c_input_stall : cover property (s_axis_video_tvalid && !s_axis_video_tready);

  // Statistics banks
  c_sts_published : cover property ($rose(sts_published));
  c_sts_release : cover property (sts_release);
  c_sts_overrun : cover property ($rose(sts_overrun));

  // Requests against the last frame on a bank leaving the pipeline
  // A frame leaves in the cycle the statistics unit retires it, and its bank is free from the next cycle.
  // Count a STATUS read at a leave only if a busy bit falls in the next cycle, so that the leaving frame was the
  // last on its bank.
  wire table_decided = reg_write_held && !fe_sof_accept;
  logic leave_decided;
  logic [2:0] leave_request;
  logic leave_read;
  logic [2:0] leave_busy;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      leave_decided <= 1'b0;
      leave_request <= 3'b000;
      leave_read <= 1'b0;
      leave_busy <= 3'b000;
    end else begin
      leave_decided <= table_decided && sts_frame_done && |(reg_table_request & reg_table_busy);
      leave_request <= reg_table_request;
      leave_read <= read_sample && read_address == `DPL_REG_STATUS && sts_frame_done && |reg_table_busy;
      leave_busy <= reg_table_busy;
    end
  end
  c_table_write_at_leave : cover property (leave_decided && !(|(leave_request & reg_table_busy)));
  c_status_read_at_leave : cover property (leave_read && |(leave_busy & ~reg_table_busy));

  // W1C writes in the cycle of the event that sets their bit
  // A geometry code arrives one cycle after the beat that records it, so its
  // write is the one of the cycle before.
  wire err_write = reg_wr_en && reg_wr_offset == `DPL_REG_ERR;
  wire overrun_write = reg_wr_en && reg_wr_offset == `DPL_REG_STATUS
                       && reg_wr_kept[`DPL_REG_STATUS_STS_OVERRUN_BIT];
  wire [9:0] err_bits = {reg_err_table, reg_err_dma, 1'b0, reg_err_geom, 1'b0};
  wire err_last_clear = err_write && err_bits != '0 && (err_bits & ~reg_wr_kept[9:0]) == '0;
  wire [6:1] geom_clear = err_write ? reg_wr_kept[6:1] : 6'd0;
  c_err_clear_at_geom_code : cover property (|($past(geom_clear) & fe_err));
  c_err_clear_at_dma_resp : cover property (err_write && reg_wr_kept[`DPL_REG_ERR_DMA_RESP_BIT] && dma_err);
  c_irq_clear_at_frame_done : cover property (irq_clear[`DPL_REG_IRQ_FRAME_DONE_BIT]
                                              && reg_irq_set[`DPL_REG_IRQ_FRAME_DONE_BIT]);
  c_irq_clear_at_geom_err : cover property ($past(irq_clear[`DPL_REG_IRQ_GEOM_ERR_BIT]) && |fe_err);
  c_irq_clear_at_dma_err : cover property (irq_clear[`DPL_REG_IRQ_DMA_ERR_BIT]
                                           && reg_irq_set[`DPL_REG_IRQ_DMA_ERR_BIT]);
  c_overrun_clear_at_event : cover property (overrun_write && sts_overrun);
  c_err_first_at_clear : cover property ((err_last_clear && dma_err) || ($past(err_last_clear) && |fe_err));

endmodule

bind dpl_top dpl_cover u_cover (
    .*,
    .reg_wr_en        (u_reg.wr_en),
    .reg_wr_offset    (u_reg.wr_offset),
    .reg_wr_data      (u_reg.wr_data),
    .reg_wr_strb      (u_reg.wr_strb),
    .reg_wr_reject    (u_reg.wr_reject),
    .reg_pending      (u_reg.pending),
    .reg_irq_set      (u_reg.irq_set),
    .reg_table_waiting(u_reg.u_table.requested),
    .reg_write_held   (u_reg.u_axil.defer_reg),
    .reg_table_request({u_reg.u_table.tone_req_reg, u_reg.u_table.cal_req_reg, u_reg.u_table.dpc_req_reg}),
    .reg_table_busy   (u_reg.table_busy),
    .reg_err_geom     (u_reg.err_geom_now),
    .reg_err_dma      (u_reg.err_dma_reg),
    .reg_err_table    (u_reg.err_table_reg)
);

// Hand the start of frame and the register write cycle to the testbench top
module dpl_probe (
    input  wire sof_accept,
    input  wire sof_handled,
    input  wire reg_write,
    output wire probe_sof_accept,
    output wire probe_sof_handled,
    output wire probe_reg_write
);

  assign probe_sof_accept  = sof_accept;
  assign probe_sof_handled = sof_handled;
  assign probe_reg_write   = reg_write;

endmodule

bind dpl_tb dpl_probe u_probe (
    .sof_accept       (u_dut.fe_sof_accept),
    .sof_handled      (u_dut.u_fe.in_valid && u_dut.u_fe.in_ready && u_dut.u_fe.in_user),
    .reg_write        (u_dut.u_reg.wr_en),
    .probe_sof_accept (probe_sof_accept),
    .probe_sof_handled(probe_sof_handled),
    .probe_reg_write  (probe_reg_write)
);

// Hand the cycle in which a frame leaves the pipeline to the testbench top
module dpl_probe_leave (
    input  wire frame_leave,
    output wire probe_frame_leave
);

  assign probe_frame_leave = frame_leave;

endmodule

bind dpl_tb dpl_probe_leave u_probe_leave (
    .frame_leave      (u_dut.sts_frame_done),
    .probe_frame_leave(probe_frame_leave)
);

// Hand the events that set W1C bits to the testbench top
module dpl_clear_probe (
    input  wire       beat_at_head,
    input  wire       beat_handled,
    input  wire       geom_err,
    input  wire       dma_err,
    input  wire       sts_frame_end,
    input  wire       sts_overrun,
    input  wire [3:0] irq_set,
    output wire       probe_beat_at_head,
    output wire       probe_beat_handled,
    output wire       probe_geom_err,
    output wire       probe_dma_err,
    output wire       probe_sts_frame_end,
    output wire       probe_sts_overrun,
    output wire [3:0] probe_irq_set
);

  assign probe_beat_at_head  = beat_at_head;
  assign probe_beat_handled  = beat_handled;
  assign probe_geom_err      = geom_err;
  assign probe_dma_err       = dma_err;
  assign probe_sts_frame_end = sts_frame_end;
  assign probe_sts_overrun   = sts_overrun;
  assign probe_irq_set       = irq_set;

endmodule

bind dpl_tb dpl_clear_probe u_clear_probe (
    .beat_at_head       (u_dut.u_fe.in_valid),
    .beat_handled       (u_dut.u_fe.in_valid && u_dut.u_fe.in_ready),
    .geom_err           (|u_dut.fe_err),
    .dma_err            (u_dut.dma_err),
    .sts_frame_end      (u_dut.pol_valid && u_dut.pol_eof),
    .sts_overrun        (u_dut.sts_overrun),
    .irq_set            (u_dut.u_reg.irq_set),
    .probe_beat_at_head (probe_beat_at_head),
    .probe_beat_handled (probe_beat_handled),
    .probe_geom_err     (probe_geom_err),
    .probe_dma_err      (probe_dma_err),
    .probe_sts_frame_end(probe_sts_frame_end),
    .probe_sts_overrun  (probe_sts_overrun),
    .probe_irq_set      (probe_irq_set)
);
