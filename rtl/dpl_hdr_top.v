// HDR merge and temporal denoiser top level

`include "dpl_hdr_defs.vh"

module dpl_hdr_top (
    input wire aclk,
    input wire aresetn,

    // Video input
    input  wire        s_axis_video_tvalid,
    output wire        s_axis_video_tready,
    input  wire [63:0] s_axis_video_tdata,
    input  wire [ 2:0] s_axis_video_tuser,
    input  wire        s_axis_video_tlast,

    // Video output
    output wire                     m_axis_video_tvalid,
    input  wire                     m_axis_video_tready,
    output wire [`DPL_HDR_OUT_W-1:0] m_axis_video_tdata,
    output wire [                0:0] m_axis_video_tuser,
    output wire                     m_axis_video_tlast,

    // State memory, read channels
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [`DPL_HDR_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [ `DPL_HDR_BUS_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    // State memory, write channels
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [  `DPL_HDR_ADDR_W-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    output wire [   `DPL_HDR_BUS_W-1:0] m_axi_wdata,
    output wire [`DPL_HDR_BUS_BYTES-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    input  wire [                  1:0] m_axi_bresp,

    // Control
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [`DPL_HDR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                     2:0] s_axil_awprot,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    output wire [                     1:0] s_axil_bresp,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    input  wire [`DPL_HDR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                     2:0] s_axil_arprot,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,

    output wire irq
);

  // Beats that can be in flight between admission and the two FIFOs, with
  // the motion unit's lag beat and the registered space signal
  localparam IN_FLIGHT = `DPL_HDR_FE_LATENCY + `DPL_HDR_NORM_LATENCY + `DPL_HDR_MOTION_LATENCY
      + `DPL_HDR_UPDATE_LATENCY + 4;

  // Settings
  wire                           cfg_enable;
  wire [       `DPL_HDR_X_W-1:0] nxt_width;
  wire [       `DPL_HDR_Y_W-1:0] nxt_height;
  wire [                    2:0] nxt_expo_count;
  wire                           nxt_expo_counted;
  wire [                    1:0] nxt_expo_first;
  wire                           nxt_sync;
  wire                           nxt_restart;
  wire [                    1:0] nxt_ring;
  wire [       `DPL_HDR_X_W-1:0] act_width;
  wire [       `DPL_HDR_Y_W-1:0] act_height;
  wire [                    1:0] act_bits;
  wire                           act_phase_x;
  wire                           act_phase_y;
  wire [     `DPL_HDR_PIX_W-1:0] act_clip;
  wire [  `DPL_HDR_BLACKS_W-1:0] act_black;
  wire [    `DPL_HDR_CONF_W-1:0] act_cmax;
  wire [   `DPL_HDR_GAINS_W-1:0] act_gain;
  wire [ `DPL_HDR_WEIGHTS_W-1:0] act_weight;
  wire [  `DPL_HDR_NOISES_W-1:0] act_noise;
  wire [    `DPL_HDR_ADDR_W-1:0] act_base;
  wire [   `DPL_HDR_PITCH_W-1:0] act_pitch;
  wire [  `DPL_HDR_STRIDE_W-1:0] act_stride;
  wire [   `DPL_HDR_SHIFT_W-1:0] act_out_shift;
  wire                           act_out_wide;
  wire                           act_out_enable;

  // Frame events and tags
  wire                           fe_sof_take;
  wire [     `DPL_HDR_ERR_W-1:0] fe_err;
  wire                           fe_tag_err;
  wire                           fe_idle;
  wire                           frame_start;
  wire [                    1:0] frame_expo;
  wire                           frame_restart;
  wire                           frame_pass;
  wire [                    1:0] frame_rd_buf;
  wire [                    1:0] frame_wr_buf;
  wire                           frame_written;
  wire                           space_ok;
  wire                           wr_space_ok;
  wire                           out_frame_written;
  wire                           out_frame_taken;
  wire                           wr_frame_done;
  wire                           wr_error;
  wire                           rd_error;

  // State credits and beats
  wire                           state_ok;
  wire                           state_take;
  wire                           state_pop;
  wire [`DPL_HDR_STATE_BEAT_W-1:0] state_data;

  // Front end to normalization
  wire                        fe_valid;
  wire                        fe_sof;
  wire                        fe_eol;
  wire                        fe_eof;
  wire                        fe_pad;
  wire [`DPL_HDR_CELLS_W-1:0] fe_cells;

  // Normalization to motion
  wire                       norm_valid;
  wire                       norm_sof;
  wire                       norm_eol;
  wire                       norm_eof;
  wire                       norm_pad;
  wire [`DPL_HDR_SMPS_W-1:0] norm_samples;

  // Motion to update
  wire                       mot_valid;
  wire                       mot_sof;
  wire                       mot_eol;
  wire                       mot_eof;
  wire                       mot_pad;
  wire [`DPL_HDR_DECS_W-1:0] mot_decided;

  // Update to output and writer
  wire                             upd_valid;
  wire                             upd_sof;
  wire                             upd_eol;
  wire                             upd_eof;
  wire [       `DPL_HDR_OUT_W-1:0] upd_pixels;
  wire [`DPL_HDR_STATE_BEAT_W-1:0] upd_state;

  // Registers
  dpl_hdr_reg u_reg (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (irq),
      .cfg_enable       (cfg_enable),
      .nxt_width        (nxt_width),
      .nxt_height       (nxt_height),
      .nxt_expo_count   (nxt_expo_count),
      .nxt_expo_counted (nxt_expo_counted),
      .nxt_expo_first   (nxt_expo_first),
      .nxt_sync         (nxt_sync),
      .nxt_restart      (nxt_restart),
      .nxt_ring         (nxt_ring),
      .act_width        (act_width),
      .act_height       (act_height),
      .act_bits         (act_bits),
      .act_phase_x      (act_phase_x),
      .act_phase_y      (act_phase_y),
      .act_clip         (act_clip),
      .act_black        (act_black),
      .act_cmax         (act_cmax),
      .act_gain         (act_gain),
      .act_weight       (act_weight),
      .act_noise        (act_noise),
      .act_base         (act_base),
      .act_pitch        (act_pitch),
      .act_stride       (act_stride),
      .act_out_shift    (act_out_shift),
      .act_out_wide     (act_out_wide),
      .act_out_enable   (act_out_enable),
      .fe_sof_take      (fe_sof_take),
      .fe_err           (fe_err),
      .fe_tag_err       (fe_tag_err),
      .fe_idle          (fe_idle),
      .frame_expo       (frame_expo),
      .frame_wr_buf     (frame_wr_buf),
      .rd_error         (rd_error),
      .wr_error         (wr_error),
      .wr_frame_done    (wr_frame_done),
      .out_frame_written(out_frame_written),
      .out_frame_taken  (out_frame_taken),
      .frame_written    (frame_written)
  );

  // Geometry checker, conditioning and frame tags
  dpl_hdr_fe u_fe (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .s_axis_video_tvalid(s_axis_video_tvalid),
      .s_axis_video_tready(s_axis_video_tready),
      .s_axis_video_tdata (s_axis_video_tdata),
      .s_axis_video_tuser (s_axis_video_tuser),
      .s_axis_video_tlast (s_axis_video_tlast),
      .cfg_enable         (cfg_enable),
      .nxt_width          (nxt_width),
      .nxt_height         (nxt_height),
      .nxt_expo_count     (nxt_expo_count),
      .nxt_expo_counted   (nxt_expo_counted),
      .nxt_expo_first     (nxt_expo_first),
      .nxt_sync           (nxt_sync),
      .nxt_restart        (nxt_restart),
      .nxt_ring           (nxt_ring),
      .act_bits           (act_bits),
      .act_clip           (act_clip),
      .act_black          (act_black),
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
      .m_valid            (fe_valid),
      .m_sof              (fe_sof),
      .m_eol              (fe_eol),
      .m_eof              (fe_eof),
      .m_pad              (fe_pad),
      .m_cells            (fe_cells)
  );

  // State reader
  dpl_hdr_rd u_rd (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .act_width    (act_width),
      .act_height   (act_height),
      .act_base     (act_base),
      .act_pitch    (act_pitch),
      .act_stride   (act_stride),
      .sof_take     (fe_sof_take),
      .frame_start  (frame_start),
      .frame_restart(frame_restart),
      .frame_rd_buf (frame_rd_buf),
      .state_ok     (state_ok),
      .state_take   (state_take),
      .state_pop    (state_pop),
      .state_data   (state_data),
      .rd_error     (rd_error)
  );

  // Join with the state, y, d and t
  dpl_hdr_norm u_norm (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .frame_expo (frame_expo),
      .act_gain   (act_gain),
      .act_noise  (act_noise),
      .s_valid    (fe_valid),
      .s_sof      (fe_sof),
      .s_eol      (fe_eol),
      .s_eof      (fe_eof),
      .s_pad      (fe_pad),
      .s_cells    (fe_cells),
      .state_pop  (state_pop),
      .state_data (state_data),
      .m_valid    (norm_valid),
      .m_sof      (norm_sof),
      .m_eol      (norm_eol),
      .m_eof      (norm_eof),
      .m_pad      (norm_pad),
      .m_samples  (norm_samples)
  );

  // Block motion decisions and row replay
  dpl_hdr_motion u_motion (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .act_width  (act_width),
      .act_height (act_height),
      .act_phase_x(act_phase_x),
      .act_phase_y(act_phase_y),
      .space_ok   (space_ok),
      .s_valid    (norm_valid),
      .s_sof      (norm_sof),
      .s_eol      (norm_eol),
      .s_eof      (norm_eof),
      .s_pad      (norm_pad),
      .s_samples  (norm_samples),
      .m_valid    (mot_valid),
      .m_sof      (mot_sof),
      .m_eol      (mot_eol),
      .m_eof      (mot_eof),
      .m_pad      (mot_pad),
      .m_decided  (mot_decided)
  );

  // Merge table, state update and output pixel
  dpl_hdr_update u_update (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .frame_expo   (frame_expo),
      .frame_pass   (frame_pass),
      .act_cmax     (act_cmax),
      .act_weight   (act_weight),
      .act_out_shift(act_out_shift),
      .act_out_wide (act_out_wide),
      .s_valid      (mot_valid),
      .s_sof        (mot_sof),
      .s_eol        (mot_eol),
      .s_eof        (mot_eof),
      .s_pad        (mot_pad),
      .s_decided    (mot_decided),
      .m_valid      (upd_valid),
      .m_sof        (upd_sof),
      .m_eol        (upd_eol),
      .m_eof        (upd_eof),
      .m_pixels     (upd_pixels),
      .m_state      (upd_state)
  );

  // State writer
  dpl_hdr_wr #(
      .IN_FLIGHT(IN_FLIGHT)
  ) u_wr (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .act_width    (act_width),
      .act_height   (act_height),
      .act_base     (act_base),
      .act_pitch    (act_pitch),
      .act_stride   (act_stride),
      .frame_start  (frame_start),
      .frame_wr_buf (frame_wr_buf),
      .s_valid      (upd_valid),
      .s_eol        (upd_eol),
      .s_eof        (upd_eof),
      .s_state      (upd_state),
      .wr_space_ok  (wr_space_ok),
      .wr_frame_done(wr_frame_done),
      .wr_error     (wr_error)
  );

  // Output FIFO, space signal and stream master
  dpl_hdr_out #(
      .IN_FLIGHT(IN_FLIGHT)
  ) u_out (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .act_out_enable     (act_out_enable),
      .wr_space_ok        (wr_space_ok),
      .s_valid            (upd_valid),
      .s_sof              (upd_sof),
      .s_eol              (upd_eol),
      .s_eof              (upd_eof),
      .s_pixels           (upd_pixels),
      .m_axis_video_tvalid(m_axis_video_tvalid),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (m_axis_video_tdata),
      .m_axis_video_tuser (m_axis_video_tuser),
      .m_axis_video_tlast (m_axis_video_tlast),
      .space_ok           (space_ok),
      .out_frame_written  (out_frame_written),
      .out_frame_taken    (out_frame_taken)
  );

endmodule
