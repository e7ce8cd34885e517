// Color-polarization test plan cover points

`include "dpl_cpd_defs.vh"
`include "dpl_cpd_regs.vh"

module dpl_cpd_cover (
    input logic aclk,
    input logic aresetn,

    input logic       s_axis_video_tvalid,
    input logic       s_axis_video_tready,
    input logic [0:0] s_axis_video_tuser,
    input logic       s_axis_video_tlast,

    input logic                        m_axis_stokes_tvalid,
    input logic                        m_axis_stokes_tready,
    input logic [ `DPL_CPD_KEEP_W-1:0] m_axis_stokes_tkeep,
    input logic [`DPL_CPD_TUSER_W-1:0] m_axis_stokes_tuser,
    input logic                        m_axis_stokes_tlast,

    input logic irq,

    input logic                            s_axil_arvalid,
    input logic                            s_axil_arready,
    input logic [`DPL_CPD_AXIL_ADDR_W-1:0] s_axil_araddr,

    // Settings and frame events between the units
    input logic                      cfg_enable,
    input logic [  `DPL_CPD_X_W-1:0] act_width,
    input logic [  `DPL_CPD_Y_W-1:0] act_height,
    input logic [               1:0] act_bits,
    input logic                      act_mode,
    input logic                      fe_sof_take,
    input logic [`DPL_CPD_ERR_W-1:0] fe_err,
    input logic                      fe_valid,
    input logic                      fe_sof,
    input logic                      fe_eof,
    input logic                      space_ok,
    input logic                      frame_done,
    input logic                      out_empty,

    // Register unit
    input logic                            pending,
    input logic [                     1:0] shadow_bits,
    input logic                            commit_taken,
    input logic                            reg_wr_en,
    input logic [`DPL_CPD_AXIL_ADDR_W-1:0] reg_wr_addr,
    input logic                            reg_wr_go,
    input logic                            reg_wr_low_byte,
    input logic [                     7:0] reg_wr_byte,

    // Geometry checker
    input logic       slice_valid,
    input logic       slice_sof,
    input logic       slice_ready,
    input logic       barrier_closed,
    input logic       geom_waiting,
    input logic       geom_in_line,
    input logic       geom_last_row,
    input logic [`DPL_CPD_ERR_W-1:0] geom_err_next
);

  localparam LANES = `DPL_CPD_LANES;
  localparam KEEP_PIX_W = `DPL_CPD_KEEP_W / LANES;
  localparam Y_W = `DPL_CPD_Y_W;
  localparam QUEUE_DEPTH = 4;

  // Geometry code bits of fe_err
  localparam ERR_SHORT_LINE = 0;
  localparam ERR_LONG_LINE = 1;
  localparam ERR_MISSING_EOL = 2;
  localparam ERR_EARLY_SOF = 3;
  localparam ERR_EXTRA_LINES = 4;
  localparam ERR_NO_SOF = 5;

  wire video_fire = s_axis_video_tvalid && s_axis_video_tready;
  wire out_fire = m_axis_stokes_tvalid && m_axis_stokes_tready;

  // Sample the active set on the front end's first beat, after the frame has loaded it
  wire frame_out = fe_valid && fe_sof;

  // Track a frame from its start until the front end has sent its last beat
  logic frame_open;
  always_ff @(posedge aclk) begin
    if (!aresetn) frame_open <= 1'b0;
    else if (fe_sof_take) frame_open <= 1'b1;
    else if (fe_valid && fe_eof) frame_open <= 1'b0;
  end

  // Queue each frame's mode and output height for the output side
  // A small superpixel frame can be written into the output FIFO whole, and the
  // next frame then loads its own set before the first one has left, so the
  // output side reads the set that the frame had when it started.
  logic [Y_W:0] frame_queue[QUEUE_DEPTH];
  logic [1:0] queue_write;
  logic [1:0] queue_read;
  logic [2:0] queue_count;
  logic loaded;
  wire [Y_W-1:0] super_height = (act_height + Y_W'(3)) >> 2;
  wire [Y_W-1:0] out_height = act_mode ? super_height : act_height;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      loaded <= 1'b0;
      queue_write <= '0;
      queue_read <= '0;
      queue_count <= '0;
    end else begin
      loaded <= fe_sof_take;
      if (loaded) begin
        frame_queue[queue_write] <= {act_mode, out_height};
        queue_write <= queue_write + 1'b1;
      end
      if (frame_done) queue_read <= queue_read + 1'b1;
      queue_count <= queue_count + 3'(loaded) - 3'(frame_done);
    end
  end
  wire out_known = queue_count != 0;
  wire out_super = frame_queue[queue_read][Y_W];
  wire [Y_W-1:0] out_lines = frame_queue[queue_read][Y_W-1:0];

  // Count output lines of the frame at the head of the queue
  logic [Y_W-1:0] out_line;
  always_ff @(posedge aclk) begin
    if (!aresetn) out_line <= '0;
    else if (frame_done) out_line <= '0;
    else if (out_fire && m_axis_stokes_tlast) out_line <= out_line + 1'b1;
  end
  wire out_last_line = out_known && out_line == out_lines - 1'b1;

  // Pixels of a beat and their flags
  logic [LANES-1:0] out_pixels;
  logic [LANES-1:0] out_saturated;
  logic [LANES-1:0] out_clamped;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_pixels[lane] = &m_axis_stokes_tkeep[lane*KEEP_PIX_W+:KEEP_PIX_W];
      out_saturated[lane] = out_pixels[lane] && m_axis_stokes_tuser[2*lane+1];
      out_clamped[lane] = out_pixels[lane] && m_axis_stokes_tuser[2*lane+2];
    end
  end
  wire super_last = out_fire && m_axis_stokes_tlast && out_known && out_super;

  // Remember an odd-beat line end for the next cycle
  logic odd_line_end;
  always_ff @(posedge aclk) begin
    if (!aresetn) odd_line_end <= 1'b0;
    else odd_line_end <= video_fire && s_axis_video_tlast && act_width[2];
  end

  // Wait for the start of frame after an enable
  logic enable_before;
  logic enable_waiting;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      enable_before <= 1'b0;
      enable_waiting <= 1'b0;
    end else begin
      enable_before <= cfg_enable;
      if (fe_sof_take || !cfg_enable) enable_waiting <= 1'b0;
      else if (!enable_before) enable_waiting <= 1'b1;
    end
  end

  wire commit_write = reg_wr_en && reg_wr_addr == `DPL_CPD_REG_COMMIT && reg_wr_low_byte && reg_wr_go;

  // Requests that meet in one cycle
  // The testbench top reads these wires to place its writes, and the cover points below count the hits.
  wire beat_handled = slice_valid && slice_ready;
  wire sof_handled = beat_handled && slice_sof;
  wire low_write = reg_wr_en && reg_wr_low_byte;
  wire ctrl_write = low_write && reg_wr_addr == `DPL_CPD_REG_CTRL;
  wire shadow_write = reg_wr_en && reg_wr_addr >= `DPL_CPD_REG_GEOM && reg_wr_addr <= `DPL_CPD_REG_WB1
                      && reg_wr_addr[1:0] == 2'b00;
  // A code counts from the cycle in which the front end handles its beat, one cycle before fe_err
  wire [2:0] irq_event = {commit_taken, |geom_err_next, frame_done};
  wire [2:0] irq_clear = (low_write && reg_wr_addr == `DPL_CPD_REG_IRQ_STATUS) ? reg_wr_byte[2:0] : 3'b000;
  wire [`DPL_CPD_ERR_W-1:0] err_clear =
      (low_write && reg_wr_addr == `DPL_CPD_REG_ERR) ? reg_wr_byte[`DPL_CPD_ERR_W:1] : '0;

  // Track the error bits as ERR holds them
  // Take each code in the cycle of its beat, so that a clear acting in that cycle leaves it set,
  // as ERR does.
  logic [`DPL_CPD_ERR_W-1:0] err_held;
  always_ff @(posedge aclk) begin
    if (!aresetn) err_held <= '0;
    else err_held <= (err_held & ~err_clear) | geom_err_next;
  end

  // A read samples its register in the cycle after its address transfer
  logic read_sample;
  logic [`DPL_CPD_AXIL_ADDR_W-1:0] read_address;
  always_ff @(posedge aclk) begin
    if (!aresetn) read_sample <= 1'b0;
    else read_sample <= s_axil_arvalid && s_axil_arready;
    if (s_axil_arvalid && s_axil_arready) read_address <= s_axil_araddr;
  end

  default clocking @(posedge aclk); endclocking
  default disable iff (!aresetn);

  // Modes and input formats
  c_mode_bilinear : cover property (frame_out && act_mode == `DPL_CPD_MODE_BILINEAR);
  c_mode_super : cover property (frame_out && act_mode == `DPL_CPD_MODE_SUPER);
  c_bits_8 : cover property (frame_out && act_bits == 2'd0);
  c_bits_10 : cover property (frame_out && act_bits == 2'd1);
  c_bits_12 : cover property (frame_out && act_bits == 2'd2);
  // The active set holds the reserved bits code as 12, so take it from the shadow set at its commit
  c_bits_reserved : cover property (commit_taken && shadow_bits == 2'd3);

  // Frame sizes
  c_size_min : cover property (frame_out && act_width == 13'd64 && act_height == 14'd8);
  c_width_max : cover property (frame_out && act_width == 13'd5376);
  c_height_max : cover property (frame_out && act_height == 14'd8192);
  c_super_rows_past_h : cover property (frame_out && act_mode == `DPL_CPD_MODE_SUPER && act_height[1:0] != 2'd0);

  // Geometry error codes
  c_geom_short_line : cover property (fe_err[ERR_SHORT_LINE]);
  c_geom_long_line : cover property (fe_err[ERR_LONG_LINE]);
  c_geom_missing_eol : cover property (fe_err[ERR_MISSING_EOL]);
  c_geom_early_sof : cover property (fe_err[ERR_EARLY_SOF]);
  c_geom_extra_lines : cover property (fe_err[ERR_EXTRA_LINES]);
  c_geom_no_sof : cover property (fe_err[ERR_NO_SOF]);

  // Commit, enable and frame barrier
  c_early_sof_pending : cover property (fe_err[ERR_EARLY_SOF] && pending);
  c_commit_taken : cover property (commit_taken);
  c_commit_last_line : cover property (commit_write && geom_in_line && geom_last_row);
  c_disable_mid_frame : cover property ($fell(cfg_enable) && frame_open);
  c_enable_mid_stream : cover property (enable_waiting && video_fire && !s_axis_video_tuser[0]);
  c_barrier_hold : cover property (cfg_enable && geom_waiting && slice_valid && slice_sof && barrier_closed);

  // Requests in the cycle in which the front end handles a start of frame
  c_commit_at_sof : cover property (commit_write && sof_handled && cfg_enable);
  c_shadow_write_at_sof : cover property (shadow_write && sof_handled && cfg_enable && pending);
  c_disable_at_sof : cover property (ctrl_write && !reg_wr_byte[0] && sof_handled && cfg_enable);
  c_enable_at_sof : cover property (ctrl_write && reg_wr_byte[0] && sof_handled && !cfg_enable);

  // Write-one-to-clear against the event that sets the bit, and a read beside a write
  c_irq_clear_at_event : cover property (|(irq_clear & irq_event));
  c_err_clear_at_event : cover property (|(err_clear & geom_err_next));
  c_err_first_after_clear : cover property ((|geom_err_next) && (|(err_held & err_clear))
                                            && !(|(err_held & ~err_clear)));
  c_read_write_one_register : cover property (read_sample && reg_wr_en && read_address == reg_wr_addr);

  // Enable changes in mid-frame while the input register slice holds beats
  c_disable_slice_full : cover property (ctrl_write && !reg_wr_byte[0] && cfg_enable && frame_open
                                         && !s_axis_video_tready);
  c_enable_slice_busy : cover property (ctrl_write && reg_wr_byte[0] && !cfg_enable && slice_valid
                                        && !slice_sof);

  // Input pacing and back-pressure
  c_odd_lines_back_to_back : cover property (odd_line_end && video_fire && act_width[2]);
  c_input_stall : cover property (s_axis_video_tvalid && !s_axis_video_tready);
  c_space_ok_threshold : cover property ($fell(space_ok));
  c_out_stall_last_line : cover property (m_axis_stokes_tvalid && !m_axis_stokes_tready && out_last_line);

  // Superpixel line ends of one to four pixels
  c_super_last_beat_1 : cover property (super_last && out_pixels == 4'b0001);
  c_super_last_beat_2 : cover property (super_last && out_pixels == 4'b0011);
  c_super_last_beat_3 : cover property (super_last && out_pixels == 4'b0111);
  c_super_last_beat_4 : cover property (super_last && out_pixels == 4'b1111);

  // Output pixel flags
  c_out_saturated : cover property (out_fire && |out_saturated);
  c_out_black_clamped : cover property (out_fire && |out_clamped);
  c_out_saturated_and_clamped : cover property (out_fire && |(out_saturated & out_clamped));

  // Reset, completion and interrupt
  c_reset_mid_frame : cover property (@(posedge aclk) disable iff (1'b0) !aresetn && (frame_open || !out_empty));
  c_frame_done : cover property (frame_done);
  c_irq : cover property ($rose(irq));

endmodule

bind dpl_cpd_top dpl_cpd_cover u_cpd_cover (
    .aclk                (aclk),
    .aresetn             (aresetn),
    .s_axis_video_tvalid (s_axis_video_tvalid),
    .s_axis_video_tready (s_axis_video_tready),
    .s_axis_video_tuser  (s_axis_video_tuser),
    .s_axis_video_tlast  (s_axis_video_tlast),
    .m_axis_stokes_tvalid(m_axis_stokes_tvalid),
    .m_axis_stokes_tready(m_axis_stokes_tready),
    .m_axis_stokes_tkeep (m_axis_stokes_tkeep),
    .m_axis_stokes_tuser (m_axis_stokes_tuser),
    .m_axis_stokes_tlast (m_axis_stokes_tlast),
    .irq                 (irq),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_araddr       (s_axil_araddr),
    .cfg_enable          (cfg_enable),
    .act_width           (act_width),
    .act_height          (act_height),
    .act_bits            (act_bits),
    .act_mode            (act_mode),
    .fe_sof_take         (fe_sof_take),
    .fe_err              (fe_err),
    .fe_valid            (fe_valid),
    .fe_sof              (fe_sof),
    .fe_eof              (fe_eof),
    .space_ok            (space_ok),
    .frame_done          (frame_done),
    .out_empty           (out_empty),
    .pending             (u_reg.pending),
    .shadow_bits         (u_reg.u_set.bits_reg),
    .commit_taken        (u_reg.commit_taken),
    .reg_wr_en           (u_reg.wr_en),
    .reg_wr_addr         (u_reg.wr_addr),
    .reg_wr_go           (u_reg.wr_data[`DPL_CPD_REG_COMMIT_GO_BIT]),
    .reg_wr_low_byte     (u_reg.wr_strb[0]),
    .reg_wr_byte         (u_reg.wr_data[7:0]),
    .slice_valid         (u_fe.in_valid),
    .slice_sof           (u_fe.in_sof),
    .slice_ready         (u_fe.in_ready),
    .barrier_closed      (u_fe.u_geom.in_flight_reg),
    .geom_waiting        (u_fe.u_geom.state_reg == 2'd0),
    .geom_in_line        (u_fe.u_geom.state_reg == 2'd1),
    .geom_last_row       (u_fe.u_geom.row_reg == u_fe.u_geom.row_last_reg),
    .geom_err_next       (u_fe.u_geom.err_next)
);

// Hand the cover module's frame and register events to the testbench top
module dpl_cpd_probe (
    input  logic                      beat_handled,
    input  logic                      sof_handled,
    input  logic                      reg_write,
    input  logic [               2:0] irq_event,
    input  logic [`DPL_CPD_ERR_W-1:0] geom_err,
    output logic                      probe_beat_handled,
    output logic                      probe_sof_handled,
    output logic                      probe_reg_write,
    output logic [               2:0] probe_irq_event,
    output logic [`DPL_CPD_ERR_W-1:0] probe_geom_err
);

  assign probe_beat_handled = beat_handled;
  assign probe_sof_handled = sof_handled;
  assign probe_reg_write = reg_write;
  assign probe_irq_event = irq_event;
  assign probe_geom_err = geom_err;

endmodule

bind dpl_cpd_tb dpl_cpd_probe u_cpd_probe (
    .beat_handled      (u_dut.u_cpd_cover.beat_handled),
    .sof_handled       (u_dut.u_cpd_cover.sof_handled),
    .reg_write         (u_dut.u_cpd_cover.reg_wr_en),
    .irq_event         (u_dut.u_cpd_cover.irq_event),
    .geom_err          (u_dut.u_cpd_cover.fe_err),
    .probe_beat_handled(probe_beat_handled),
    .probe_sof_handled (probe_sof_handled),
    .probe_reg_write   (probe_reg_write),
    .probe_irq_event   (probe_irq_event),
    .probe_geom_err    (probe_geom_err)
);
