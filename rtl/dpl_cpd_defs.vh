// Color-polarization demosaic definitions

`ifndef DPL_CPD_DEFS_VH
`define DPL_CPD_DEFS_VH

// Lanes and pixel cells
`define DPL_CPD_LANES 4
`define DPL_CPD_RAW_W 16
`define DPL_CPD_PIX_W 12
`define DPL_CPD_CELL_W 14
`define DPL_CPD_CELL_SAT 12
`define DPL_CPD_CELL_BLACK 13

// Window of each beat: rows at offsets -3 to 3, columns -3 to 6
`define DPL_CPD_WIN_ROWS 7
`define DPL_CPD_WIN_COLS 10
`define DPL_CPD_WIN_W (`DPL_CPD_WIN_ROWS * `DPL_CPD_WIN_COLS * `DPL_CPD_CELL_W)

// Channels, 12.4 channel values
`define DPL_CPD_CHANNELS 16
`define DPL_CPD_CHAN_W 16
`define DPL_CPD_CHANS_W (`DPL_CPD_LANES * `DPL_CPD_CHANNELS * `DPL_CPD_CHAN_W)

// Output components
`define DPL_CPD_COMPS 9
`define DPL_CPD_COMP_W 16
`define DPL_CPD_OUT_PIX_W (`DPL_CPD_COMPS * `DPL_CPD_COMP_W)
`define DPL_CPD_OUT_W (`DPL_CPD_LANES * `DPL_CPD_OUT_PIX_W)
`define DPL_CPD_KEEP_W (`DPL_CPD_OUT_W / 8)
`define DPL_CPD_TUSER_W (2 * `DPL_CPD_LANES + 1)

// Settings
`define DPL_CPD_X_W 13
`define DPL_CPD_Y_W 14
`define DPL_CPD_MAP_W 64
`define DPL_CPD_BLACK_W 12
`define DPL_CPD_BLACKS_W (4 * `DPL_CPD_BLACK_W)
`define DPL_CPD_GAIN_W 16
`define DPL_CPD_GAINS_W (3 * `DPL_CPD_GAIN_W)
`define DPL_CPD_ERR_W 6
`define DPL_CPD_AXIL_ADDR_W 8

// Modes
`define DPL_CPD_MODE_BILINEAR 1'b0
`define DPL_CPD_MODE_SUPER 1'b1

// Quadrants of the channel code
`define DPL_CPD_QUAD_R 2'd0
`define DPL_CPD_QUAD_GR 2'd1
`define DPL_CPD_QUAD_GB 2'd2
`define DPL_CPD_QUAD_B 2'd3

// Cycles from a beat entering each unit to its result leaving it
`define DPL_CPD_FE_LATENCY 2
`define DPL_CPD_WIN_LATENCY 4
`define DPL_CPD_INTERP_LATENCY 3
`define DPL_CPD_STOKES_LATENCY 4
`define DPL_CPD_PACK_LATENCY 1

`endif
