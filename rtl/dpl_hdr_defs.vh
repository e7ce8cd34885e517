// HDR merge and temporal denoiser definitions

`ifndef DPL_HDR_DEFS_VH
`define DPL_HDR_DEFS_VH

// Lanes and input samples
`define DPL_HDR_LANES 4
`define DPL_HDR_RAW_W 16
`define DPL_HDR_PIX_W 12
`define DPL_HDR_LEVEL_W 4
`define DPL_HDR_LEVELS 16
`define DPL_HDR_TAG_W 2

// Front-end cell: 11:0 x after black level and alignment, 15:12 level, 16 clipped
`define DPL_HDR_CELL_X_LSB 0
`define DPL_HDR_CELL_LEVEL_LSB 12
`define DPL_HDR_CELL_CLIP 16
`define DPL_HDR_CELL_W 17
`define DPL_HDR_CELLS_W (`DPL_HDR_LANES * `DPL_HDR_CELL_W)

// Values in unsigned 20.4, signed differences, confidence
`define DPL_HDR_VAL_W 24
`define DPL_HDR_DIFF_W 25
`define DPL_HDR_CONF_W 6
`define DPL_HDR_SUM_W 26

// State word: 23:0 V, 29:24 C, 30 B, 31 zero
`define DPL_HDR_STATE_W 32
`define DPL_HDR_STATE_V_LSB 0
`define DPL_HDR_STATE_C_LSB 24
`define DPL_HDR_STATE_B 30
`define DPL_HDR_STATE_BEAT_W (`DPL_HDR_LANES * `DPL_HDR_STATE_W)

// Normalized sample: y, V, C, B, clipped, level, d, t
`define DPL_HDR_SMP_Y_LSB 0
`define DPL_HDR_SMP_V_LSB 24
`define DPL_HDR_SMP_C_LSB 48
`define DPL_HDR_SMP_B 54
`define DPL_HDR_SMP_CLIP 55
`define DPL_HDR_SMP_LEVEL_LSB 56
`define DPL_HDR_SMP_D_LSB 60
`define DPL_HDR_SMP_T_LSB 84
`define DPL_HDR_SMP_W 108
`define DPL_HDR_SMPS_W (`DPL_HDR_LANES * `DPL_HDR_SMP_W)

// Decided sample: the first 60 bits of the normalized sample, then moved
`define DPL_HDR_DEC_MOVED 60
`define DPL_HDR_DEC_W 61
`define DPL_HDR_DECS_W (`DPL_HDR_LANES * `DPL_HDR_DEC_W)

// Output pixels
`define DPL_HDR_OUT_PIX_W 16
`define DPL_HDR_OUT_W (`DPL_HDR_LANES * `DPL_HDR_OUT_PIX_W)

// Settings
`define DPL_HDR_X_W 13
`define DPL_HDR_Y_W 14
`define DPL_HDR_BLACK_W 12
`define DPL_HDR_BLACKS_W (4 * `DPL_HDR_BLACK_W)
`define DPL_HDR_EXPOS 4
`define DPL_HDR_GAIN_W 16
`define DPL_HDR_GAINS_W (`DPL_HDR_EXPOS * `DPL_HDR_GAIN_W)
`define DPL_HDR_WEIGHT_W 4
`define DPL_HDR_WEIGHTS_W (`DPL_HDR_EXPOS * `DPL_HDR_LEVELS * `DPL_HDR_WEIGHT_W)
`define DPL_HDR_NOISE_W 12
`define DPL_HDR_NOISES_W (`DPL_HDR_LEVELS * `DPL_HDR_NOISE_W)
`define DPL_HDR_SHIFT_W 4
`define DPL_HDR_ERR_W 6
`define DPL_HDR_AXIL_ADDR_W 8

// Memory
`define DPL_HDR_ADDR_W 40
`define DPL_HDR_BUS_W 256
`define DPL_HDR_BUS_BYTES 32
`define DPL_HDR_PITCH_W 32
`define DPL_HDR_STRIDE_W 16
`define DPL_HDR_BURST_MAX 16
`define DPL_HDR_OUTSTANDING 16
`define DPL_HDR_RD_FIFO_DEPTH 256

// Reciprocal table: entries for n = 1 to 78, 17 bits, 2^16 / n rounded
`define DPL_HDR_RECIP_N 78
`define DPL_HDR_RECIP_W 17
`define DPL_HDR_RECIP_SHIFT 16

// Cycles from a beat entering each unit to its result leaving it. The motion
// unit's figure counts from the beat that releases a stored beat.
`define DPL_HDR_FE_LATENCY 2
`define DPL_HDR_NORM_LATENCY 4
`define DPL_HDR_MOTION_LATENCY 7
`define DPL_HDR_UPDATE_LATENCY 6

`endif
