// Interpolation and Stokes chain for the unit testbench

`include "dpl_cpd_defs.vh"

module dpl_cpd_datapath_tb (
    input  wire                        aclk,
    input  wire                        aresetn,
    input  wire                        act_mode,
    input  wire [  `DPL_CPD_MAP_W-1:0] act_map,
    input  wire [`DPL_CPD_GAINS_W-1:0] act_gain,
    input  wire                        s_valid,
    input  wire                        s_sof,
    input  wire                        s_eol,
    input  wire                        s_eof,
    input  wire [                 1:0] s_row,
    input  wire [  `DPL_CPD_WIN_W-1:0] s_window,
    output wire                        int_valid,
    output wire                        int_sof,
    output wire                        int_eol,
    output wire                        int_eof,
    output wire [`DPL_CPD_CHANS_W-1:0] int_channels,
    output wire [  `DPL_CPD_LANES-1:0] int_sat,
    output wire [  `DPL_CPD_LANES-1:0] int_black,
    output wire                        stk_valid,
    output wire                        stk_sof,
    output wire                        stk_eol,
    output wire                        stk_eof,
    output wire [  `DPL_CPD_OUT_W-1:0] stk_pixels,
    output wire [  `DPL_CPD_LANES-1:0] stk_sat,
    output wire [  `DPL_CPD_LANES-1:0] stk_black
);

  dpl_cpd_interp u_interp (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_mode  (act_mode),
      .act_map   (act_map),
      .s_valid   (s_valid),
      .s_sof     (s_sof),
      .s_eol     (s_eol),
      .s_eof     (s_eof),
      .s_row     (s_row),
      .s_window  (s_window),
      .m_valid   (int_valid),
      .m_sof     (int_sof),
      .m_eol     (int_eol),
      .m_eof     (int_eof),
      .m_channels(int_channels),
      .m_sat     (int_sat),
      .m_black   (int_black)
  );

  dpl_cpd_stokes u_stokes (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .act_gain  (act_gain),
      .s_valid   (int_valid),
      .s_sof     (int_sof),
      .s_eol     (int_eol),
      .s_eof     (int_eof),
      .s_channels(int_channels),
      .s_sat     (int_sat),
      .s_black   (int_black),
      .m_valid   (stk_valid),
      .m_sof     (stk_sof),
      .m_eol     (stk_eol),
      .m_eof     (stk_eof),
      .m_pixels  (stk_pixels),
      .m_sat     (stk_sat),
      .m_black   (stk_black)
  );

endmodule
