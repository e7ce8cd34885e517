// HDR test plan cover points

`include "dpl_hdr_defs.vh"

module dpl_hdr_cover (
    input logic aclk,
    input logic aresetn,

    input logic s_axis_video_tvalid,
    input logic s_axis_video_tready,

    input logic m_axis_video_tvalid,
    input logic m_axis_video_tready,

    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [39:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        m_axi_rlast,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [39:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 1:0] m_axi_bresp,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [ 7:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [ 7:0] s_axil_araddr,

    input logic irq,

    // The front end handles a start of frame in this cycle
    input logic fe_sof_take,

    // Head of the front end's input slice, its removal, admitted or dropped, and a short line's pad
    input logic fe_in_valid,
    input logic fe_in_sof,
    input logic fe_in_ready,
    input logic fe_state_take,
    input logic fe_line_pad,

    // Frame tags and restart causes, as the front-end checker derives them
    input logic       expo_counted,
    input logic [2:0] expo_count,
    input int         expo_count_acting,
    input int         counted_index,
    input logic       sync,
    input logic [1:0] in_tag,
    input logic       tag_bad,
    input logic       restart_now,
    input logic       restart_pending,
    input logic       commit_restart,
    input logic       cause_reset,
    input logic       cause_disable,
    input logic       cause_write_error,

    // Motion grid and flush
    input logic                    motion_valid,
    input logic                    motion_sof,
    input logic                    phase_x,
    input logic                    phase_y,
    input logic [`DPL_HDR_Y_W-1:0] height,
    input logic                    replay_step,
    input logic                    tail_first,

    // Merge table row of each lane entering the update
    input logic                        update_valid,
    input logic [3*`DPL_HDR_LANES-1:0] update_rows,

    // Error codes recorded (bit n-1 for code n) and frames done
    input logic [ 8:0] err_event,
    input logic [15:0] frames_done,

    // Read FIFO full, write FIFO at its admission limit
    input logic read_fifo_full,
    input logic write_valid,
    input logic write_space_ok
);

  localparam logic [7:0] COMMIT_ADDR = 8'h0C;
  localparam OUTSTANDING_W = 6;

  // Note a start of frame that waited at the head of the slice, outside a short line's pad
  logic sof_waited;
  always_ff @(posedge aclk) begin
    if (!aresetn) sof_waited <= 1'b0;
    else sof_waited <= fe_in_valid && fe_in_sof && !fe_in_ready && !fe_line_pad;
  end

  // Tell the harness the cycle in which the front end first sees each start of frame, which records
  // codes 3 and 4, the cycle of every one handled, and of every one dropped at the head of the slice,
  // which only a disabled front end does. The front end reads no input while it pads a short line, so
  // a start of frame that reaches the head then is first seen after the pad.
  import "DPI-C" function void dpl_hdr_cover_sof_take();
  import "DPI-C" function void dpl_hdr_cover_sof_drop();
  import "DPI-C" function void dpl_hdr_cover_sof_seen();
  always @(posedge aclk) begin
    if (aresetn && fe_in_valid && fe_in_sof && !fe_line_pad && !sof_waited) dpl_hdr_cover_sof_seen();
    if (aresetn && fe_sof_take) dpl_hdr_cover_sof_take();
    if (aresetn && fe_in_valid && fe_in_sof && fe_in_ready && !fe_state_take)
      dpl_hdr_cover_sof_drop();
  end

  // Find the cycle in which a COMMIT write is taken, the later of its aw and w transfers
  wire  aw_fire = s_axil_awvalid && s_axil_awready;
  wire  w_fire = s_axil_wvalid && s_axil_wready;
  logic aw_held;
  logic aw_commit;
  logic w_held;
  logic w_go;
  wire  write_taken = (aw_held || aw_fire) && (w_held || w_fire) && (aw_fire || w_fire);
  wire  write_commit = aw_fire ? s_axil_awaddr == COMMIT_ADDR : aw_commit;
  wire  write_go = w_fire ? s_axil_wdata[0] && s_axil_wstrb[0] : w_go;
  wire  commit_write = write_taken && write_commit && write_go;
  always_ff @(posedge aclk) begin
    if (!aresetn || write_taken) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      aw_commit <= 1'b0;
      w_go <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held   <= 1'b1;
        aw_commit <= s_axil_awaddr == COMMIT_ADDR;
      end
      if (w_fire) begin
        w_held <= 1'b1;
        w_go   <= s_axil_wdata[0] && s_axil_wstrb[0];
      end
    end
  end

  // Bursts outstanding at the memory port
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_mem_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  logic [OUTSTANDING_W-1:0] reads_out;
  logic [OUTSTANDING_W-1:0] writes_out;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      reads_out  <= '0;
      writes_out <= '0;
    end else begin
      reads_out  <= reads_out + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(r_last_fire);
      writes_out <= writes_out + OUTSTANDING_W'(aw_mem_fire) - OUTSTANDING_W'(b_fire);
    end
  end

  // Trust the burst counts only after their first reset, because the first
  // reset cycle still sees their random initial values
  logic counts_valid;
  initial counts_valid = 1'b0;
  always @(posedge aclk) begin
    if (!aresetn) counts_valid <= 1'b1;
  end

  // Remember the last cycle's commit and start of frame
  logic commit_before;
  logic sof_before;
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      commit_before <= 1'b0;
      sof_before <= 1'b0;
    end else begin
      commit_before <= commit_write;
      sof_before <= fe_sof_take;
    end
  end

  // Bursts shorter than 16 words, ending at a 4 KB boundary or elsewhere
  wire ar_short = ar_fire && m_axi_arlen != 8'd15;
  wire aw_short = aw_mem_fire && m_axi_awlen != 8'd15;
  wire ar_page_end = 7'(m_axi_araddr[11:5] + m_axi_arlen[6:0]) == 7'h7F;
  wire aw_page_end = 7'(m_axi_awaddr[11:5] + m_axi_awlen[6:0]) == 7'h7F;

  // Merge table rows over the lanes
  localparam logic [2:0] ROW_KEEP = 3'd0;
  localparam logic [2:0] ROW_CLEAN_FIRST = 3'd1;
  localparam logic [2:0] ROW_CLEAN_MOVED = 3'd2;
  localparam logic [2:0] ROW_CLEAN_STATIC = 3'd3;
  localparam logic [2:0] ROW_CLIP_FIRST = 3'd4;
  localparam logic [2:0] ROW_CLIP_BOUND = 3'd5;
  localparam logic [2:0] ROW_CLIP_MOVED = 3'd6;
  localparam logic [2:0] ROW_CLIP_STATIC = 3'd7;
  logic [7:0] rows_seen;

  always_comb begin
    rows_seen = '0;
    for (int lane = 0; lane < `DPL_HDR_LANES; lane++) begin
      rows_seen[update_rows[3*lane+:3]] = update_valid;
    end
  end

  wire sof_counted = fe_sof_take && expo_counted;
  wire sof_tagged = fe_sof_take && !expo_counted && !tag_bad;
  wire read_slverr = m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b10;
  wire read_decerr = m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b11;
  wire frame_first = motion_valid && motion_sof;

  // Count each frame done from the counter's own reset value
  logic [15:0] frames_done_before;

  always_ff @(posedge aclk) begin
    if (!aresetn) frames_done_before <= '0;
    else frames_done_before <= frames_done;
  end

  default clocking @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // COMMIT around the start of frame
  c_sof_take :
  cover property (fe_sof_take);
  // A COMMIT acts in the cycle after its transfer
  c_commit_acts_at_sof :
  cover property (commit_before && fe_sof_take);
  c_commit_acts_cycle_after_sof :
  cover property (commit_write && fe_sof_take);
  c_commit_acts_two_after_sof :
  cover property (commit_write && sof_before);

  // Exposure index of each frame
  c_tag_0 :
  cover property (sof_tagged && in_tag == 2'd0);
  c_tag_1 :
  cover property (sof_tagged && in_tag == 2'd1);
  c_tag_2 :
  cover property (sof_tagged && in_tag == 2'd2);
  c_tag_3 :
  cover property (sof_tagged && in_tag == 2'd3);
  c_counted_0 :
  cover property (sof_counted && counted_index == 0);
  c_counted_1 :
  cover property (sof_counted && counted_index == 1);
  c_counted_2 :
  cover property (sof_counted && counted_index == 2);
  c_counted_3 :
  cover property (sof_counted && counted_index == 3);
  c_counted_sync :
  cover property (sof_counted && sync);
  c_bad_tag :
  cover property (fe_sof_take && tag_bad);
  c_bad_tag_restart :
  cover property (fe_sof_take && tag_bad && restart_now);

  // Exposure counts, as they act
  c_count_1 :
  cover property (fe_sof_take && expo_count_acting == 1);
  c_count_2 :
  cover property (fe_sof_take && expo_count_acting == 2);
  c_count_3 :
  cover property (fe_sof_take && expo_count_acting == 3);
  c_count_4 :
  cover property (fe_sof_take && expo_count_acting == 4);
  c_count_zero :
  cover property (fe_sof_take && expo_count == 3'd0);
  c_count_above_4 :
  cover property (fe_sof_take && expo_count > 3'd4);

  // Restart causes
  c_restart_reset :
  cover property (fe_sof_take && cause_reset);
  c_restart_disable :
  cover property (fe_sof_take && cause_disable && !cause_reset);
  c_restart_write_error :
  cover property (fe_sof_take && cause_write_error);
  c_restart_commit :
  cover property (fe_sof_take && commit_restart && !restart_pending);

  // Grid phases and half blocks
  c_phase_00 :
  cover property (frame_first && !phase_x && !phase_y);
  c_phase_10 :
  cover property (frame_first && phase_x && !phase_y);
  c_phase_01 :
  cover property (frame_first && !phase_x && phase_y);
  c_phase_11 :
  cover property (frame_first && phase_x && phase_y);
  c_half_block_last_row :
  cover property (frame_first && height[0] != phase_y);
  c_flush_alone :
  cover property (replay_step && tail_first);
  c_flush_partner :
  cover property (replay_step && !tail_first);

  // Rows of the merge table
  c_merge_pad_or_pass :
  cover property (rows_seen[ROW_KEEP]);
  c_merge_clean_first :
  cover property (rows_seen[ROW_CLEAN_FIRST]);
  c_merge_clean_moved :
  cover property (rows_seen[ROW_CLEAN_MOVED]);
  c_merge_clean_static :
  cover property (rows_seen[ROW_CLEAN_STATIC]);
  c_merge_clip_first :
  cover property (rows_seen[ROW_CLIP_FIRST]);
  c_merge_clip_bound :
  cover property (rows_seen[ROW_CLIP_BOUND]);
  c_merge_clip_moved :
  cover property (rows_seen[ROW_CLIP_MOVED]);
  c_merge_clip_static :
  cover property (rows_seen[ROW_CLIP_STATIC]);

  // Error codes
  c_err_code_1 :
  cover property (err_event[0]);
  c_err_code_2 :
  cover property (err_event[1]);
  c_err_code_3 :
  cover property (err_event[2]);
  c_err_code_4 :
  cover property (err_event[3]);
  c_err_code_5 :
  cover property (err_event[4]);
  c_err_code_6 :
  cover property (err_event[5]);
  c_err_code_7 :
  cover property (err_event[6]);
  c_err_code_8 :
  cover property (err_event[7]);
  c_err_code_9 :
  cover property (err_event[8]);
  c_frame_done :
  cover property (frames_done != frames_done_before);

  // Memory
  c_read_slverr :
  cover property (read_slverr);
  c_read_decerr :
  cover property (read_decerr);
  c_write_slverr :
  cover property (b_fire && m_axi_bresp == 2'b10);
  c_write_decerr :
  cover property (b_fire && m_axi_bresp == 2'b11);
  c_read_cut_page :
  cover property (ar_short && ar_page_end);
  c_read_cut_row :
  cover property (ar_short && !ar_page_end);
  c_write_cut_page :
  cover property (aw_short && aw_page_end);
  c_write_cut_row :
  cover property (aw_short && !aw_page_end);
  c_read_fifo_full :
  cover property (read_fifo_full);
  c_write_fifo_high :
  cover property (write_valid && !write_space_ok);
  c_reads_outstanding_16 :
  cover property (reads_out == OUTSTANDING_W'(16));
  c_writes_outstanding_16 :
  cover property (writes_out == OUTSTANDING_W'(16));
  c_read_and_write_stalled :
  cover property (m_axi_arvalid && !m_axi_arready && m_axi_awvalid && !m_axi_awready);

  // Reset under traffic
  c_reset_reads_outstanding :
  cover property (@(posedge aclk) disable iff (1'b0) !aresetn && counts_valid && reads_out != '0);
  c_reset_writes_outstanding :
  cover property (@(posedge aclk) disable iff (1'b0) !aresetn && counts_valid && writes_out != '0);

  // Streams and interrupt
  c_input_stall :
  cover property (s_axis_video_tvalid && !s_axis_video_tready);
  c_output_stall :
  cover property (m_axis_video_tvalid && !m_axis_video_tready);
  c_irq :
  cover property ($rose(irq));

  // Requests that meet in one cycle
  localparam logic [7:0] CTRL_ADDR = 8'h08;
  localparam logic [7:0] EXPO_ADDR = 8'h54;
  localparam logic [7:0] SHADOW_FIRST = 8'h40;
  localparam logic [7:0] SHADOW_LAST = 8'hBC;

  // Carry each register write to its write cycle, the cycle after the later of its transfers
  logic [ 7:0] aw_address;
  logic [31:0] w_data;
  logic [ 3:0] w_strobe;
  logic        write_cycle;
  logic [ 7:0] write_address;
  logic [31:0] write_data;
  logic [ 3:0] write_strobe;

  always_ff @(posedge aclk) begin
    if (aw_fire) aw_address <= s_axil_awaddr;
    if (w_fire) begin
      w_data   <= s_axil_wdata;
      w_strobe <= s_axil_wstrb;
    end
    if (write_taken) begin
      write_address <= aw_fire ? s_axil_awaddr : aw_address;
      write_data    <= w_fire ? s_axil_wdata : w_data;
      write_strobe  <= w_fire ? s_axil_wstrb : w_strobe;
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) write_cycle <= 1'b0;
    else write_cycle <= write_taken;
  end

  // Find the cycle in which a read samples its register, the cycle after its ar transfer
  wire        read_fire = s_axil_arvalid && s_axil_arready;
  logic       read_sample;
  logic [7:0] read_address;

  always_ff @(posedge aclk) begin
    if (!aresetn) read_sample <= 1'b0;
    else read_sample <= read_fire;
    if (read_fire) read_address <= s_axil_araddr;
  end

  // Follow CTRL.ENABLE, the pending commit and the exposure counts as the writes set them
  wire shadow_write = write_cycle && write_address >= SHADOW_FIRST && write_address <= SHADOW_LAST &&
      write_address[1:0] == 2'b00;
  wire ctrl_write = write_cycle && write_address == CTRL_ADDR && write_strobe[0];
  wire count_write = write_cycle && write_address == EXPO_ADDR && write_strobe[0];
  logic enable_set;
  logic commit_pending;
  logic [2:0] count_written;
  int count_before;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      enable_set     <= 1'b0;
      commit_pending <= 1'b0;
      count_written  <= 3'd1;
      count_before   <= 1;
    end else begin
      if (ctrl_write) enable_set <= write_data[0];
      if (commit_before) commit_pending <= 1'b1;
      else if (fe_sof_take) commit_pending <= 1'b0;
      if (count_write) count_written <= write_data[2:0];
      if (fe_sof_take) count_before <= expo_count_acting;
    end
  end

  // A tag that one of the two counts calls bad and the other good
  int count_shadow;

  always_comb begin
    count_shadow = int'(count_written);
    if (count_shadow == 0) count_shadow = 1;
    if (count_shadow > 4) count_shadow = 4;
  end

  wire tag_count_decides = !expo_counted && (int'(in_tag) >= count_before) != (int'(in_tag) >= count_shadow);
  wire tag_commit_decides = !expo_counted && (int'(in_tag) >= count_before) != tag_bad;

  c_shadow_write_sof_same_cycle :
  cover property (shadow_write && fe_sof_take && commit_pending);
  c_disable_sof_same_cycle :
  cover property (ctrl_write && !write_data[0] && enable_set && fe_sof_take);
  c_enable_sof_head_same_cycle :
  cover property (ctrl_write && write_data[0] && !enable_set && fe_in_valid && fe_in_sof);
  c_tag_commit_taken :
  cover property (fe_sof_take && commit_pending && tag_commit_decides);
  c_tag_commit_same_cycle :
  cover property (commit_before && fe_sof_take && !commit_pending && tag_count_decides);
  c_read_write_same_cycle :
  cover property (read_sample && write_cycle && read_address == write_address);

endmodule

bind dpl_hdr_top dpl_hdr_cover u_hdr_cover (
    .aclk               (aclk),
    .aresetn            (aresetn),
    .s_axis_video_tvalid(s_axis_video_tvalid),
    .s_axis_video_tready(s_axis_video_tready),
    .m_axis_video_tvalid(m_axis_video_tvalid),
    .m_axis_video_tready(m_axis_video_tready),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bresp        (m_axi_bresp),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_araddr      (s_axil_araddr),
    .irq                (irq),
    .fe_sof_take        (fe_sof_take),
    .fe_in_valid        (u_fe.u_fe_checker.in_valid),
    .fe_in_sof          (u_fe.u_fe_checker.in_sof),
    .fe_in_ready        (u_fe.u_fe_checker.in_ready),
    .fe_state_take      (u_fe.u_fe_checker.state_take),
    .fe_line_pad        (u_fe.u_geom.u_geom_checker.line_pad),
    .expo_counted       (u_fe.u_fe_checker.nxt_expo_counted),
    .expo_count         (u_fe.u_fe_checker.nxt_expo_count),
    .expo_count_acting  (u_fe.u_fe_checker.count),
    .counted_index      (u_fe.u_fe_checker.counted_index),
    .sync               (u_fe.u_fe_checker.nxt_sync),
    .in_tag             (u_fe.u_fe_checker.in_tag),
    .tag_bad            (u_fe.u_fe_checker.tag_bad),
    .restart_now        (u_fe.u_fe_checker.restart_now),
    .restart_pending    (u_fe.u_fe_checker.restart_pending),
    .commit_restart     (u_fe.u_fe_checker.nxt_restart),
    .cause_reset        (u_fe.u_fe_checker.cause_reset),
    .cause_disable      (u_fe.u_fe_checker.cause_disable),
    .cause_write_error  (u_fe.u_fe_checker.cause_write_error),
    .motion_valid       (u_motion.s_valid),
    .motion_sof         (u_motion.s_sof),
    .phase_x            (u_motion.act_phase_x),
    .phase_y            (u_motion.act_phase_y),
    .height             (u_motion.act_height),
    .replay_step        (u_motion.replay_step),
    .tail_first         (u_motion.tail_first_reg),
    .update_valid       (u_update.u_update_checker.s_valid),
    .update_rows        (u_update.u_update_checker.rows_in),
    .err_event          (u_reg.u_reg_checker.err_event),
    .frames_done        (u_reg.u_reg_checker.frames_done),
    .read_fifo_full     (u_rd.u_rd_checker.fifo_full),
    .write_valid        (u_wr.u_wr_checker.s_valid),
    .write_space_ok     (u_wr.u_wr_checker.wr_space_ok)
);
