// Dipolog-ISP shared definitions

`ifndef DPL_DEFS_VH
`define DPL_DEFS_VH

// Lanes and pixel widths
`define DPL_LANES 4
`define DPL_RAW_W 16
`define DPL_PIX_W 12
`define DPL_INT_W 14
`define DPL_INT_FRAC 2
`define DPL_STK_W 19
`define DPL_STK_FRAC 2
`define DPL_COEF_W 16
`define DPL_COEF_FRAC 14
`define DPL_DOLP_W 16
`define DPL_AOLP_W 16

// Geometry widths
`define DPL_X_W 13
`define DPL_Y_W 14
`define DPL_FRAME_W 16

// Orientation codes
`define DPL_ORI_0 2'd0
`define DPL_ORI_45 2'd1
`define DPL_ORI_90 2'd2
`define DPL_ORI_135 2'd3

// Demosaic modes
`define DPL_DMS_BILINEAR 2'd0
`define DPL_DMS_EDGE 2'd1
`define DPL_DMS_SUPER 2'd2

// Input width codes
`define DPL_BITS_8 2'd0
`define DPL_BITS_10 2'd1
`define DPL_BITS_12 2'd2

// Plane formats
`define DPL_FMT_W 4
`define DPL_FMT_OFF 4'd0
`define DPL_FMT_S0 4'd1
`define DPL_FMT_S1 4'd2
`define DPL_FMT_S2 4'd3
`define DPL_FMT_DOLP8 4'd4
`define DPL_FMT_DOLP16 4'd5
`define DPL_FMT_AOLP8 4'd6
`define DPL_FMT_AOLP16 4'd7
`define DPL_FMT_RGB 4'd8

// Plane slots and the memory bus
`define DPL_SLOTS 5
`define DPL_ADDR_W 40
`define DPL_BUS_W 256
`define DPL_BUS_BYTES 32
`define DPL_BYTES_W 6
`define DPL_STRIDE_W 24
`define DPL_PITCH_W 32

// Reserved AoLP codes
`define DPL_AOLP16_INVALID 16'hFFFF
`define DPL_AOLP8_INVALID 8'hFF

// RGB flag byte bits (bits 31:24 of an RGB pixel)
`define DPL_RGB_FLAG_SAT 0
`define DPL_RGB_FLAG_CLAMP 1
`define DPL_RGB_FLAG_FLOOR 2
`define DPL_RGB_FLAG_PAD 3

// Geometry error codes
`define DPL_ERR_W 4
`define DPL_ERR_SHORT_LINE 4'd1
`define DPL_ERR_LONG_LINE 4'd2
`define DPL_ERR_MISSING_EOL 4'd3
`define DPL_ERR_EARLY_SOF 4'd4
`define DPL_ERR_EXTRA_LINES 4'd5
`define DPL_ERR_NO_SOF 4'd6
`define DPL_ERR_DMA_RESP 4'd8
`define DPL_ERR_TABLE_BUSY 4'd9

// Table sizes
`define DPL_DEFECTS 4096
`define DPL_DEFECT_W 26
`define DPL_KNOTS_MAX 33
`define DPL_KNOT_IDX_W 11
`define DPL_KNOT_W 192
`define DPL_TONE_ENTRIES 256
`define DPL_TILES 256
`define DPL_STS_WORD_IDX_W 6

// AXI4-Lite address width
`define DPL_AXIL_ADDR_W 18

`endif
