// Dipolog-ISP top level

`include "dpl_defs.vh"

module dpl_top (
    input  wire                          aclk,
    input  wire                          aresetn,

    // Video input
    input  wire                          s_axis_video_tvalid,
    output wire                          s_axis_video_tready,
    input  wire [63:0]                   s_axis_video_tdata,
    input  wire [0:0]                    s_axis_video_tuser,
    input  wire                          s_axis_video_tlast,

    // Memory write master
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    output wire [`DPL_ADDR_W-1:0]        m_axi_awaddr,
    output wire [7:0]                    m_axi_awlen,
    output wire [2:0]                    m_axi_awsize,
    output wire [1:0]                    m_axi_awburst,
    output wire [3:0]                    m_axi_awcache,
    output wire [2:0]                    m_axi_awprot,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    output wire [`DPL_BUS_W-1:0]         m_axi_wdata,
    output wire [`DPL_BUS_BYTES-1:0]     m_axi_wstrb,
    output wire                          m_axi_wlast,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    input  wire [1:0]                    m_axi_bresp,

    // Control
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire [`DPL_AXIL_ADDR_W-1:0]   s_axil_awaddr,
    input  wire [2:0]                    s_axil_awprot,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    input  wire [31:0]                   s_axil_wdata,
    input  wire [3:0]                    s_axil_wstrb,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    output wire [1:0]                    s_axil_bresp,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    input  wire [`DPL_AXIL_ADDR_W-1:0]   s_axil_araddr,
    input  wire [2:0]                    s_axil_arprot,
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,
    output wire [31:0]                   s_axil_rdata,
    output wire [1:0]                    s_axil_rresp,

    output wire                          irq
);

  localparam LANES = `DPL_LANES;
  localparam SLOTS = `DPL_SLOTS;

  // Active configuration
  wire                                   cfg_enable;
  wire [`DPL_X_W-1:0]                    act_width;
  wire [`DPL_Y_W-1:0]                    act_height;
  wire [`DPL_X_W-1:0]                    act_x0;
  wire [`DPL_Y_W-2:0]                    act_y0;
  wire [1:0]                             act_bits;
  wire [7:0]                             act_layout;
  wire [1:0]                             act_dms;
  wire                                   act_half;
  wire [4*`DPL_PIX_W-1:0]                act_black;
  wire [5:0]                             act_cal_knots_x;
  wire [5:0]                             act_cal_knots_y;
  wire [8:0]                             act_cal_spacing;
  wire                                   act_cal_bank;
  wire                                   act_cal_bypass;
  wire [17:0]                            act_pol_floor;
  wire [7:0]                             act_dms_ratio;
  wire                                   act_dpc_static;
  wire                                   act_dpc_dynamic;
  // The list walk runs from the snapshot, so the active bank and count are
  // not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                   act_dpc_bank;
  wire [12:0]                            act_dpc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DPL_PIX_W-1:0]                  act_dpc_hot;
  wire [`DPL_PIX_W-1:0]                  act_dpc_cold;
  wire [7:0]                             act_map_gain;
  wire [3:0]                             act_map_shift;
  wire                                   act_map_tone_bank;
  wire [15:0]                            act_sts_thresh;
  wire [7:0]                             act_burst_age;
  wire [SLOTS*`DPL_FMT_W-1:0]            act_plane_fmt;
  wire [SLOTS*`DPL_ADDR_W-1:0]           act_plane_base;
  wire [SLOTS*`DPL_STRIDE_W-1:0]         act_plane_stride;
  wire [SLOTS*`DPL_PITCH_W-1:0]          act_plane_pitch;

  // Geometry of a frame accepted in this cycle
  wire [`DPL_X_W-1:0]                    nxt_width;
  wire [`DPL_Y_W-1:0]                    nxt_height;
  wire [`DPL_X_W-1:0]                    nxt_x0;
  wire [`DPL_Y_W-2:0]                    nxt_y0;

  // List settings of the frame accepted last
  wire                                   list_static;
  wire                                   list_bank;
  wire [12:0]                            list_count;

  // Frame events
  wire                                   fe_sof_accept;
  wire                                   fe_frame_start;
  wire                                   frame_start;
  wire [`DPL_FRAME_W-1:0]                frame_number;
  wire [5:0]                             fe_err;
  wire                                   fe_idle;
  wire                                   dma_idle;
  wire                                   dma_entry_free;
  wire                                   space_ok;
  wire                                   dma_frame_done;
  wire [`DPL_FRAME_W-1:0]                dma_done_frame;
  wire [1:0]                             dma_done_slot;
  wire                                   dma_err;
  wire [`DPL_FRAME_W-1:0]                dma_err_frame;
  wire                                   map_frame_end;
  wire [31:0]                            map_sat_count;
  wire [31:0]                            map_clamp_count;
  wire [7:0]                             eff_layout;

  // Table writes
  wire                                   dpc_wr_en;
  wire                                   dpc_wr_bank;
  wire [11:0]                            dpc_wr_addr;
  wire [`DPL_DEFECT_W-1:0]               dpc_wr_data;
  wire                                   cal_wr_en;
  wire                                   cal_wr_bank;
  wire [`DPL_KNOT_IDX_W-1:0]             cal_wr_knot;
  wire [`DPL_KNOT_W-1:0]                 cal_wr_data;
  wire                                   tone_wr_en;
  wire                                   tone_wr_bank;
  wire [7:0]                             tone_wr_addr;
  wire [7:0]                             tone_wr_data;

  // Statistics read-out and hand-over
  wire                                   sts_rd_en;
  wire [13:0]                            sts_rd_addr;
  wire [31:0]                            sts_rd_data;
  wire                                   sts_rd_valid;
  wire                                   sts_release;
  wire                                   sts_frame_done;
  wire                                   sts_published;
  wire [`DPL_FRAME_W-1:0]                sts_pub_frame;
  wire                                   sts_overrun;

  // Front end to demosaic
  wire                                   fe_valid;
  wire                                   fe_sof;
  wire                                   fe_eol;
  wire                                   fe_eof;
  wire [LANES*`DPL_PIX_W-1:0]            fe_data;
  wire [LANES-1:0]                       fe_sat;
  wire [LANES-1:0]                       fe_pad;

  // Demosaic to calibration
  wire                                   dms_valid;
  wire                                   dms_sof;
  wire                                   dms_eol;
  wire                                   dms_eof;
  wire [LANES-1:0]                       dms_mask;
  wire [LANES*4*`DPL_INT_W-1:0]          dms_int;
  wire [LANES-1:0]                       dms_sat;
  wire [LANES-1:0]                       dms_pad;

  // Calibration to polarization
  wire                                   cal_valid;
  wire                                   cal_sof;
  wire                                   cal_eol;
  wire                                   cal_eof;
  wire [LANES-1:0]                       cal_mask;
  wire [LANES*`DPL_STK_W-1:0]            cal_s0;
  wire [LANES*`DPL_STK_W-1:0]            cal_s1;
  wire [LANES*`DPL_STK_W-1:0]            cal_s2;
  wire [LANES-1:0]                       cal_sat;
  wire [LANES-1:0]                       cal_pad;

  // Polarization to map and statistics
  wire                                   pol_valid;
  wire                                   pol_sof;
  wire                                   pol_eol;
  wire                                   pol_eof;
  wire [LANES-1:0]                       pol_mask;
  wire [LANES*`DPL_STK_W-1:0]            pol_s0;
  wire [LANES*`DPL_STK_W-1:0]            pol_s1;
  wire [LANES*`DPL_STK_W-1:0]            pol_s2;
  wire [LANES*`DPL_DOLP_W-1:0]           pol_dolp;
  wire [LANES*`DPL_AOLP_W-1:0]           pol_aolp;
  wire [LANES-1:0]                       pol_sat;
  wire [LANES-1:0]                       pol_pad;
  wire [LANES-1:0]                       pol_clamp;
  wire [LANES-1:0]                       pol_floor;

  // Map to DMA
  wire [SLOTS-1:0]                       map_word_valid;
  wire [SLOTS*`DPL_BUS_W-1:0]            map_word_data;
  wire [SLOTS*`DPL_BYTES_W-1:0]          map_word_bytes;
  wire [SLOTS-1:0]                       map_word_eol;
  wire [SLOTS-1:0]                       map_word_eof;

  // Registers
  dpl_reg u_reg (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .irq               (irq),
      .cfg_enable        (cfg_enable),
      .act_width         (act_width),
      .act_height        (act_height),
      .act_x0            (act_x0),
      .act_y0            (act_y0),
      .act_bits          (act_bits),
      .act_layout        (act_layout),
      .act_dms           (act_dms),
      .act_half          (act_half),
      .act_black         (act_black),
      .act_cal_knots_x   (act_cal_knots_x),
      .act_cal_knots_y   (act_cal_knots_y),
      .act_cal_spacing   (act_cal_spacing),
      .act_cal_bank      (act_cal_bank),
      .act_cal_bypass    (act_cal_bypass),
      .act_pol_floor     (act_pol_floor),
      .act_dms_ratio     (act_dms_ratio),
      .act_dpc_static    (act_dpc_static),
      .act_dpc_dynamic   (act_dpc_dynamic),
      .act_dpc_bank      (act_dpc_bank),
      .act_dpc_count     (act_dpc_count),
      .act_dpc_hot       (act_dpc_hot),
      .act_dpc_cold      (act_dpc_cold),
      .act_map_gain      (act_map_gain),
      .act_map_shift     (act_map_shift),
      .act_map_tone_bank (act_map_tone_bank),
      .act_sts_thresh    (act_sts_thresh),
      .act_burst_age     (act_burst_age),
      .act_plane_fmt     (act_plane_fmt),
      .act_plane_base    (act_plane_base),
      .act_plane_stride  (act_plane_stride),
      .act_plane_pitch   (act_plane_pitch),
      .nxt_width         (nxt_width),
      .nxt_height        (nxt_height),
      .nxt_x0            (nxt_x0),
      .nxt_y0            (nxt_y0),
      .list_static       (list_static),
      .list_bank         (list_bank),
      .list_count        (list_count),
      .fe_sof_accept     (fe_sof_accept),
      .fe_frame_start    (fe_frame_start),
      .frame_start       (frame_start),
      .frame_number      (frame_number),
      .fe_err            (fe_err),
      .fe_idle           (fe_idle),
      .dma_idle          (dma_idle),
      .dma_frame_done    (dma_frame_done),
      .dma_done_frame    (dma_done_frame),
      .dma_done_slot     (dma_done_slot),
      .dma_err           (dma_err),
      .dma_err_frame     (dma_err_frame),
      .map_frame_end     (map_frame_end),
      .map_sat_count     (map_sat_count),
      .map_clamp_count   (map_clamp_count),
      .dpc_wr_en         (dpc_wr_en),
      .dpc_wr_bank       (dpc_wr_bank),
      .dpc_wr_addr       (dpc_wr_addr),
      .dpc_wr_data       (dpc_wr_data),
      .cal_wr_en         (cal_wr_en),
      .cal_wr_bank       (cal_wr_bank),
      .cal_wr_knot       (cal_wr_knot),
      .cal_wr_data       (cal_wr_data),
      .tone_wr_en        (tone_wr_en),
      .tone_wr_bank      (tone_wr_bank),
      .tone_wr_addr      (tone_wr_addr),
      .tone_wr_data      (tone_wr_data),
      .sts_rd_en         (sts_rd_en),
      .sts_rd_addr       (sts_rd_addr),
      .sts_rd_data       (sts_rd_data),
      .sts_rd_valid      (sts_rd_valid),
      .sts_release       (sts_release),
      .sts_frame_done    (sts_frame_done),
      .sts_published     (sts_published),
      .sts_pub_frame     (sts_pub_frame),
      .sts_overrun       (sts_overrun)
  );

  // Front end
  dpl_fe u_fe (
      .aclk                (aclk),
      .aresetn             (aresetn),
      .s_axis_video_tvalid (s_axis_video_tvalid),
      .s_axis_video_tready (s_axis_video_tready),
      .s_axis_video_tdata  (s_axis_video_tdata),
      .s_axis_video_tuser  (s_axis_video_tuser),
      .s_axis_video_tlast  (s_axis_video_tlast),
      .cfg_enable          (cfg_enable),
      .nxt_width           (nxt_width),
      .nxt_height          (nxt_height),
      .nxt_x0              (nxt_x0),
      .nxt_y0              (nxt_y0),
      .act_width           (act_width),
      .act_height          (act_height),
      .act_x0              (act_x0),
      .act_y0              (act_y0),
      .act_bits            (act_bits),
      .act_layout          (act_layout),
      .act_black           (act_black),
      .act_dpc_static      (act_dpc_static),
      .act_dpc_dynamic     (act_dpc_dynamic),
      .list_static         (list_static),
      .list_bank           (list_bank),
      .list_count          (list_count),
      .act_dpc_hot         (act_dpc_hot),
      .act_dpc_cold        (act_dpc_cold),
      .dpc_wr_en           (dpc_wr_en),
      .dpc_wr_bank         (dpc_wr_bank),
      .dpc_wr_addr         (dpc_wr_addr),
      .dpc_wr_data         (dpc_wr_data),
      .fe_sof_accept       (fe_sof_accept),
      .fe_frame_start      (fe_frame_start),
      .fe_err              (fe_err),
      .fe_idle             (fe_idle),
      .frame_retired       (sts_frame_done),
      .dma_entry_free      (dma_entry_free),
      .space_ok            (space_ok),
      .eff_layout          (eff_layout),
      .m_valid             (fe_valid),
      .m_sof               (fe_sof),
      .m_eol               (fe_eol),
      .m_eof               (fe_eof),
      .m_data              (fe_data),
      .m_sat               (fe_sat),
      .m_pad               (fe_pad)
  );

  // Demosaic
  dpl_dms u_dms (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .act_width     (act_width),
      .act_height    (act_height),
      .act_x0        (act_x0),
      .act_y0        (act_y0),
      .act_dms       (act_dms),
      .act_half      (act_half),
      .act_dms_ratio (act_dms_ratio),
      .eff_layout    (eff_layout),
      .space_ok      (space_ok),
      .s_valid       (fe_valid),
      .s_sof         (fe_sof),
      .s_eol         (fe_eol),
      .s_eof         (fe_eof),
      .s_data        (fe_data),
      .s_sat         (fe_sat),
      .s_pad         (fe_pad),
      .m_valid       (dms_valid),
      .m_sof         (dms_sof),
      .m_eol         (dms_eol),
      .m_eof         (dms_eof),
      .m_mask        (dms_mask),
      .m_int         (dms_int),
      .m_sat         (dms_sat),
      .m_pad         (dms_pad)
  );

  // Calibration
  dpl_cal u_cal (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .act_width       (act_width),
      .act_x0          (act_x0),
      .act_y0          (act_y0),
      .act_half        (act_half),
      .act_cal_knots_x (act_cal_knots_x),
      .act_cal_knots_y (act_cal_knots_y),
      .act_cal_spacing (act_cal_spacing),
      .act_cal_bank    (act_cal_bank),
      .act_cal_bypass  (act_cal_bypass),
      .frame_start     (frame_start),
      .cal_wr_en       (cal_wr_en),
      .cal_wr_bank     (cal_wr_bank),
      .cal_wr_knot     (cal_wr_knot),
      .cal_wr_data     (cal_wr_data),
      .s_valid         (dms_valid),
      .s_sof           (dms_sof),
      .s_eol           (dms_eol),
      .s_eof           (dms_eof),
      .s_mask          (dms_mask),
      .s_int           (dms_int),
      .s_sat           (dms_sat),
      .s_pad           (dms_pad),
      .m_valid         (cal_valid),
      .m_sof           (cal_sof),
      .m_eol           (cal_eol),
      .m_eof           (cal_eof),
      .m_mask          (cal_mask),
      .m_s0            (cal_s0),
      .m_s1            (cal_s1),
      .m_s2            (cal_s2),
      .m_sat           (cal_sat),
      .m_pad           (cal_pad)
  );

  // Polarization descriptors
  dpl_pol u_pol (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .act_pol_floor (act_pol_floor),
      .s_valid       (cal_valid),
      .s_sof         (cal_sof),
      .s_eol         (cal_eol),
      .s_eof         (cal_eof),
      .s_mask        (cal_mask),
      .s_s0          (cal_s0),
      .s_s1          (cal_s1),
      .s_s2          (cal_s2),
      .s_sat         (cal_sat),
      .s_pad         (cal_pad),
      .m_valid       (pol_valid),
      .m_sof         (pol_sof),
      .m_eol         (pol_eol),
      .m_eof         (pol_eof),
      .m_mask        (pol_mask),
      .m_s0          (pol_s0),
      .m_s1          (pol_s1),
      .m_s2          (pol_s2),
      .m_dolp        (pol_dolp),
      .m_aolp        (pol_aolp),
      .m_sat         (pol_sat),
      .m_pad         (pol_pad),
      .m_clamp       (pol_clamp),
      .m_floor       (pol_floor)
  );

  // Color map and plane packing
  dpl_map u_map (
      .aclk              (aclk),
      .aresetn           (aresetn),
      .act_plane_fmt     (act_plane_fmt),
      .act_map_gain      (act_map_gain),
      .act_map_shift     (act_map_shift),
      .act_map_tone_bank (act_map_tone_bank),
      .tone_wr_en        (tone_wr_en),
      .tone_wr_bank      (tone_wr_bank),
      .tone_wr_addr      (tone_wr_addr),
      .tone_wr_data      (tone_wr_data),
      .s_valid           (pol_valid),
      .s_sof             (pol_sof),
      .s_eol             (pol_eol),
      .s_eof             (pol_eof),
      .s_mask            (pol_mask),
      .s_s0              (pol_s0),
      .s_s1              (pol_s1),
      .s_s2              (pol_s2),
      .s_dolp            (pol_dolp),
      .s_aolp            (pol_aolp),
      .s_sat             (pol_sat),
      .s_pad             (pol_pad),
      .s_clamp           (pol_clamp),
      .s_floor           (pol_floor),
      .frame_end         (map_frame_end),
      .sat_count         (map_sat_count),
      .clamp_count       (map_clamp_count),
      .m_word_valid      (map_word_valid),
      .m_word_data       (map_word_data),
      .m_word_bytes      (map_word_bytes),
      .m_word_eol        (map_word_eol),
      .m_word_eof        (map_word_eof)
  );

  // Write DMA
  dpl_dma u_dma (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp),
      .act_plane_fmt    (act_plane_fmt),
      .act_plane_base   (act_plane_base),
      .act_plane_stride (act_plane_stride),
      .act_plane_pitch  (act_plane_pitch),
      .act_burst_age    (act_burst_age),
      .frame_start      (frame_start),
      .frame_number     (frame_number),
      .frame_end        (map_frame_end),
      .entry_free       (dma_entry_free),
      .space_ok         (space_ok),
      .s_word_valid     (map_word_valid),
      .s_word_data      (map_word_data),
      .s_word_bytes     (map_word_bytes),
      .s_word_eol       (map_word_eol),
      .s_word_eof       (map_word_eof),
      .frame_done       (dma_frame_done),
      .done_frame       (dma_done_frame),
      .done_slot        (dma_done_slot),
      .err              (dma_err),
      .err_frame        (dma_err_frame),
      .idle             (dma_idle)
  );

  // Tile statistics
  dpl_sts u_sts (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .act_width     (act_width),
      .act_height    (act_height),
      .act_half      (act_half),
      .act_sts_thresh(act_sts_thresh),
      .frame_start   (frame_start),
      .frame_number  (frame_number),
      .s_valid       (pol_valid),
      .s_sof         (pol_sof),
      .s_eol         (pol_eol),
      .s_eof         (pol_eof),
      .s_mask        (pol_mask),
      .s_s0          (pol_s0),
      .s_dolp        (pol_dolp),
      .s_aolp        (pol_aolp),
      .s_pad         (pol_pad),
      .s_floor       (pol_floor),
      .map_frame_end (map_frame_end),
      .rd_en         (sts_rd_en),
      .rd_addr       (sts_rd_addr),
      .rd_data       (sts_rd_data),
      .rd_valid      (sts_rd_valid),
      .release_req   (sts_release),
      .frame_done    (sts_frame_done),
      .published     (sts_published),
      .pub_frame     (sts_pub_frame),
      .overrun       (sts_overrun)
  );

endmodule
