// Front end

`include "dpl_defs.vh"

module dpl_fe (
    input  wire                             aclk,
    input  wire                             aresetn,
    input  wire                             s_axis_video_tvalid,
    output wire                             s_axis_video_tready,
    input  wire [                     63:0] s_axis_video_tdata,
    input  wire [                      0:0] s_axis_video_tuser,
    input  wire                             s_axis_video_tlast,
    input  wire                             cfg_enable,
    input  wire [             `DPL_X_W-1:0] nxt_width,
    input  wire [             `DPL_Y_W-1:0] nxt_height,
    input  wire [             `DPL_X_W-1:0] nxt_x0,
    input  wire [             `DPL_Y_W-2:0] nxt_y0,
    input  wire [             `DPL_X_W-1:0] act_width,
    input  wire [             `DPL_Y_W-1:0] act_height,
    input  wire [             `DPL_X_W-1:0] act_x0,
    input  wire [             `DPL_Y_W-2:0] act_y0,
    input  wire [                      1:0] act_bits,
    input  wire [                      7:0] act_layout,
    input  wire [         4*`DPL_PIX_W-1:0] act_black,
    input  wire                             act_dpc_static,
    input  wire                             act_dpc_dynamic,
    input  wire                             list_static,
    input  wire                             list_bank,
    input  wire [                     12:0] list_count,
    input  wire [           `DPL_PIX_W-1:0] act_dpc_hot,
    input  wire [           `DPL_PIX_W-1:0] act_dpc_cold,
    input  wire                             dpc_wr_en,
    input  wire                             dpc_wr_bank,
    input  wire [                     11:0] dpc_wr_addr,
    input  wire [        `DPL_DEFECT_W-1:0] dpc_wr_data,
    output wire                             fe_sof_accept,
    output wire                             fe_frame_start,
    output wire [                      5:0] fe_err,
    output wire                             fe_idle,
    input  wire                             frame_retired,
    input  wire                             dma_entry_free,
    input  wire                             space_ok,
    output wire [                      7:0] eff_layout,
    output wire                             m_valid,
    output wire                             m_sof,
    output wire                             m_eol,
    output wire                             m_eof,
    output wire [`DPL_LANES*`DPL_PIX_W-1:0] m_data,
    output wire [           `DPL_LANES-1:0] m_sat,
    output wire [           `DPL_LANES-1:0] m_pad
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;
  localparam ENTRY_W = PIX_W + 3;
  localparam TAPS = 5;
  localparam COLUMNS = 2 * LANES;
  localparam ALIGN = 4;

  // Effective layout in output coordinates
  wire [1:0] phase = {act_y0[0], act_x0[0]};
  reg [7:0] layout_shifted;
  reg [1:0] source;
  integer quadrant;

  always @(*) begin
    for (quadrant = 0; quadrant < 4; quadrant = quadrant + 1) begin
      source = quadrant[1:0] ^ phase;
      layout_shifted[2*quadrant+:2] = act_layout[{source, 1'b0}+:2];
    end
  end

  assign eff_layout = layout_shifted;

  // Geometry checker
  wire        seq_valid;
  wire        seq_first;
  wire        seq_eol;
  wire        seq_last;
  wire        seq_pad;
  wire        seq_row_odd;
  wire [63:0] seq_data;
  wire        seq_walk;
  wire        seq_walk_first;
  wire        seq_walk_eol;

  // Register the input, so that tready depends on no input in the same cycle
  wire        slice_ready;
  wire        in_valid;
  wire        in_ready;
  wire [63:0] in_data;
  wire        in_user;
  wire        in_last;

  dpl_skid #(
      .WIDTH(66)
  ) u_input_slice (
      .aclk   (aclk),
      .aresetn(aresetn),
      .s_valid(s_axis_video_tvalid),
      .s_ready(slice_ready),
      .s_data ({s_axis_video_tuser[0], s_axis_video_tlast, s_axis_video_tdata}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data ({in_user, in_last, in_data})
  );

  assign s_axis_video_tready = aresetn && slice_ready;

  dpl_fe_seq u_seq (
      .aclk               (aclk),
      .aresetn            (aresetn),
      .s_axis_video_tvalid(in_valid),
      .s_axis_video_tready(in_ready),
      .s_axis_video_tdata (in_data),
      .s_axis_video_tuser (in_user),
      .s_axis_video_tlast (in_last),
      .cfg_enable         (cfg_enable),
      .nxt_width          (nxt_width),
      .nxt_height         (nxt_height),
      .nxt_x0             (nxt_x0),
      .nxt_y0             (nxt_y0),
      .frame_retired      (frame_retired),
      .dma_entry_free     (dma_entry_free),
      .space_ok           (space_ok),
      .fe_sof_accept      (fe_sof_accept),
      .fe_frame_start     (fe_frame_start),
      .fe_err             (fe_err),
      .fe_idle            (fe_idle),
      .m_valid            (seq_valid),
      .m_first            (seq_first),
      .m_eol              (seq_eol),
      .m_last             (seq_last),
      .m_pad              (seq_pad),
      .m_row_odd          (seq_row_odd),
      .m_data             (seq_data),
      .m_walk             (seq_walk),
      .m_walk_first       (seq_walk_first),
      .m_walk_eol         (seq_walk_eol)
  );

  // Pixel conditioning
  wire                   cond_valid;
  wire                   cond_first;
  wire                   cond_eol;
  wire                   cond_last;
  wire [LANES*PIX_W-1:0] cond_data;
  wire [      LANES-1:0] cond_sat;
  wire [      LANES-1:0] cond_pad;

  dpl_fe_cond u_cond (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_bits  (act_bits),
      .act_layout(act_layout),
      .act_black (act_black),
      .s_valid   (seq_valid),
      .s_first   (seq_first),
      .s_eol     (seq_eol),
      .s_last    (seq_last),
      .s_pad     (seq_pad),
      .s_row_odd (seq_row_odd),
      .s_data    (seq_data),
      .m_valid   (cond_valid),
      .m_first   (cond_first),
      .m_eol     (cond_eol),
      .m_last    (cond_last),
      .m_data    (cond_data),
      .m_sat     (cond_sat),
      .m_pad     (cond_pad)
  );

  // Static defect list, walked over every row of the checked input in sensor
  // coordinates
  wire [LANES-1:0] match_defect;

  dpl_fe_match u_match (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .frame_static(list_static),
      .frame_bank  (list_bank),
      .frame_count (list_count),
      .dpc_wr_en   (dpc_wr_en),
      .dpc_wr_bank (dpc_wr_bank),
      .dpc_wr_addr (dpc_wr_addr),
      .dpc_wr_data (dpc_wr_data),
      .s_valid     (seq_walk),
      .s_first     (seq_walk_first),
      .s_eol       (seq_walk_eol),
      .m_defect    (match_defect)
  );

  // Hold the conditioned pixels until their defect flags are ready. The
  // matcher needs this lead because its prefetch can only start once the
  // frame's settings are known, which is after the frame's first beat.
  reg     [      ALIGN-1:0] align_valid_reg;
  reg     [            2:0] align_flags_reg [0:ALIGN-1];
  reg     [LANES*PIX_W-1:0] align_data_reg  [0:ALIGN-1];
  reg     [      LANES-1:0] align_sat_reg   [0:ALIGN-1];
  reg     [      LANES-1:0] align_pad_reg   [0:ALIGN-1];
  integer                   align;

  always @(posedge aclk) begin
    if (!aresetn) begin
      align_valid_reg <= {ALIGN{1'b0}};
    end else begin
      align_valid_reg <= {align_valid_reg[ALIGN-2:0], cond_valid};
    end
  end

  always @(posedge aclk) begin
    if (cond_valid) begin
      align_flags_reg[0] <= {cond_first, cond_eol, cond_last};
      align_data_reg[0]  <= cond_data;
      align_sat_reg[0]   <= cond_sat;
      align_pad_reg[0]   <= cond_pad;
    end
    for (align = 1; align < ALIGN; align = align + 1) begin
      if (align_valid_reg[align-1]) begin
        align_flags_reg[align] <= align_flags_reg[align-1];
        align_data_reg[align]  <= align_data_reg[align-1];
        align_sat_reg[align]   <= align_sat_reg[align-1];
        align_pad_reg[align]   <= align_pad_reg[align-1];
      end
    end
  end

  wire                   aligned_valid = align_valid_reg[ALIGN-1];
  wire                   aligned_first = align_flags_reg[ALIGN-1][2];
  wire                   aligned_eol = align_flags_reg[ALIGN-1][1];
  wire                   aligned_last = align_flags_reg[ALIGN-1][0];

  // Region-of-interest crop
  wire                   crop_valid;
  wire                   crop_sof;
  wire                   crop_eof;
  wire [LANES*PIX_W-1:0] crop_data;
  wire [      LANES-1:0] crop_sat;
  wire [      LANES-1:0] crop_pad;
  wire [      LANES-1:0] crop_defect;

  dpl_fe_crop u_crop (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_width (act_width),
      .act_height(act_height),
      .act_shift (act_x0[1:0]),
      .space_ok  (space_ok),
      .s_valid   (aligned_valid),
      .s_first   (aligned_first),
      .s_eol     (aligned_eol),
      .s_last    (aligned_last),
      .s_data    (align_data_reg[ALIGN-1]),
      .s_sat     (align_sat_reg[ALIGN-1]),
      .s_pad     (align_pad_reg[ALIGN-1]),
      .s_defect  (match_defect),
      .m_valid   (crop_valid),
      .m_sof     (crop_sof),
      .m_eof     (crop_eof),
      .m_data    (crop_data),
      .m_sat     (crop_sat),
      .m_pad     (crop_pad),
      .m_defect  (crop_defect)
  );

  // Line buffers, two-line lag and mirrored window
  wire                            window_valid;
  wire                            window_sof;
  wire                            window_eol;
  wire                            window_eof;
  wire [         LANES*PIX_W-1:0] window_data;
  wire [               LANES-1:0] window_sat;
  wire [               LANES-1:0] window_pad;
  wire [               LANES-1:0] window_defect;
  wire [TAPS*COLUMNS*ENTRY_W-1:0] window_block;

  dpl_fe_window u_window (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_width (act_width),
      .act_height(act_height),
      .act_x0    (act_x0),
      .act_y0    (act_y0),
      .space_ok  (space_ok),
      .s_valid   (crop_valid),
      .s_sof     (crop_sof),
      .s_eof     (crop_eof),
      .s_data    (crop_data),
      .s_sat     (crop_sat),
      .s_pad     (crop_pad),
      .s_defect  (crop_defect),
      .m_valid   (window_valid),
      .m_sof     (window_sof),
      .m_eol     (window_eol),
      .m_eof     (window_eof),
      .m_data    (window_data),
      .m_sat     (window_sat),
      .m_pad     (window_pad),
      .m_defect  (window_defect),
      .m_window  (window_block)
  );

  // Dynamic detection and replacement by the neighbors' median
  dpl_fe_dpc u_dpc (
      .aclk           (aclk),
      .aresetn        (aresetn),
      .act_dpc_static (act_dpc_static),
      .act_dpc_dynamic(act_dpc_dynamic),
      .act_dpc_hot    (act_dpc_hot),
      .act_dpc_cold   (act_dpc_cold),
      .s_valid        (window_valid),
      .s_sof          (window_sof),
      .s_eol          (window_eol),
      .s_eof          (window_eof),
      .s_data         (window_data),
      .s_sat          (window_sat),
      .s_pad          (window_pad),
      .s_defect       (window_defect),
      .s_window       (window_block),
      .m_valid        (m_valid),
      .m_sof          (m_sof),
      .m_eol          (m_eol),
      .m_eof          (m_eof),
      .m_data         (m_data),
      .m_sat          (m_sat),
      .m_pad          (m_pad)
  );

endmodule
