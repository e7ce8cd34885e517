/* Dipolog-ISP HDR merge and temporal denoiser register map */

#ifndef DPL_HDR_REGS_H
#define DPL_HDR_REGS_H

/* Identification */
#define DPL_HDR_ID                   0x00u
#define DPL_HDR_ID_VALUE             0x48445201u
#define DPL_HDR_VERSION              0x04u
#define DPL_HDR_VERSION_MAJOR_SHIFT  16
#define DPL_HDR_VERSION_MAJOR_MASK   0xFFFF0000u
#define DPL_HDR_VERSION_MINOR_MASK   0x0000FFFFu
#define DPL_HDR_VERSION_MAJOR        1u
#define DPL_HDR_VERSION_MINOR        2u
#define DPL_HDR_VERSION_VALUE        ((DPL_HDR_VERSION_MAJOR << DPL_HDR_VERSION_MAJOR_SHIFT) | DPL_HDR_VERSION_MINOR)

/* Control */
#define DPL_HDR_CTRL                 0x08u
#define DPL_HDR_CTRL_ENABLE          0x00000001u
#define DPL_HDR_CTRL_OUT_ENABLE      0x00000002u
#define DPL_HDR_CTRL_RESET           0x00000002u
#define DPL_HDR_COMMIT               0x0Cu
#define DPL_HDR_COMMIT_GO            0x00000001u

/* Status */
#define DPL_HDR_STATUS               0x10u
#define DPL_HDR_STATUS_IDLE          0x00000001u
#define DPL_HDR_STATUS_PENDING       0x00000002u
#define DPL_HDR_STATUS_EXPO_SHIFT    4
#define DPL_HDR_STATUS_EXPO_MASK     0x00000030u
#define DPL_HDR_STATUS_BUFFER_SHIFT  8
#define DPL_HDR_STATUS_BUFFER_MASK   0x00000300u
#define DPL_HDR_STATUS_BUFFER_VALID  0x00001000u
#define DPL_HDR_STATUS_FRAME_SHIFT   16
#define DPL_HDR_STATUS_FRAME_MASK    0xFFFF0000u
#define DPL_HDR_STATUS_RESET         0x00000031u

/* Interrupts */
#define DPL_HDR_IRQ_STATUS           0x14u
#define DPL_HDR_IRQ_ENABLE           0x18u
#define DPL_HDR_IRQ_FRAME_DONE       0x00000001u
#define DPL_HDR_IRQ_GEOM_ERR         0x00000002u
#define DPL_HDR_IRQ_MEM_ERR          0x00000004u
#define DPL_HDR_IRQ_TAG_ERR          0x00000008u
#define DPL_HDR_IRQ_COMMIT_TAKEN     0x00000010u
#define DPL_HDR_IRQ_ALL              0x0000001Fu

/* Errors, bit n for error code n */
#define DPL_HDR_ERR                  0x1Cu
#define DPL_HDR_ERR_SHORT_LINE       0x00000002u
#define DPL_HDR_ERR_LONG_LINE        0x00000004u
#define DPL_HDR_ERR_MISSING_EOL      0x00000008u
#define DPL_HDR_ERR_EARLY_SOF        0x00000010u
#define DPL_HDR_ERR_EXTRA_LINES      0x00000020u
#define DPL_HDR_ERR_NO_SOF           0x00000040u
#define DPL_HDR_ERR_READ_RESP        0x00000080u
#define DPL_HDR_ERR_WRITE_RESP       0x00000100u
#define DPL_HDR_ERR_BAD_TAG          0x00000200u
#define DPL_HDR_ERR_GEOM_ALL         0x0000007Eu
#define DPL_HDR_ERR_ALL              0x000003FEu
#define DPL_HDR_ERR_CODE_READ_RESP   7u
#define DPL_HDR_ERR_CODE_WRITE_RESP  8u
#define DPL_HDR_ERR_CODE_BAD_TAG     9u
#define DPL_HDR_ERR_FIRST            0x20u
#define DPL_HDR_ERR_FIRST_CODE_MASK  0x0000000Fu
#define DPL_HDR_ERR_FIRST_FRAME_SHIFT 16
#define DPL_HDR_ERR_FIRST_FRAME_MASK 0xFFFF0000u
#define DPL_HDR_FRAME_COUNT          0x24u
#define DPL_HDR_FRAME_COUNT_MASK     0x0000FFFFu

/* Shadow set: geometry */
#define DPL_HDR_GEOM                 0x40u
#define DPL_HDR_GEOM_WIDTH_SHIFT     0
#define DPL_HDR_GEOM_WIDTH_MASK      0x00001FFFu
#define DPL_HDR_GEOM_HEIGHT_SHIFT    16
#define DPL_HDR_GEOM_HEIGHT_MASK     0x3FFF0000u
#define DPL_HDR_GEOM_RESET           0x00080040u

/* Shadow set: input format and block grid phase */
#define DPL_HDR_FORMAT               0x44u
#define DPL_HDR_FORMAT_BITS_SHIFT    0
#define DPL_HDR_FORMAT_BITS_MASK     0x00000003u
#define DPL_HDR_FORMAT_BITS_8        0u
#define DPL_HDR_FORMAT_BITS_10       1u
#define DPL_HDR_FORMAT_BITS_12       2u
#define DPL_HDR_FORMAT_PHASE_X       0x00000010u
#define DPL_HDR_FORMAT_PHASE_Y       0x00000020u
#define DPL_HDR_FORMAT_RESET         0x00000002u

/* Shadow set: clip level in input codes */
#define DPL_HDR_CLIP_LEVEL           0x48u
#define DPL_HDR_CLIP_LEVEL_MASK      0x00000FFFu
#define DPL_HDR_CLIP_LEVEL_RESET     0x00000FFFu

/* Shadow set: black level per 2x2 phase (x mod 2, y mod 2), in input codes */
#define DPL_HDR_BLACK0               0x4Cu
#define DPL_HDR_BLACK1               0x50u
#define DPL_HDR_BLACK_LO_SHIFT       0
#define DPL_HDR_BLACK_HI_SHIFT       16
#define DPL_HDR_BLACK_MASK           0x00000FFFu

/* Shadow set: exposure cycle */
#define DPL_HDR_EXPO                 0x54u
#define DPL_HDR_EXPO_COUNT_SHIFT     0
#define DPL_HDR_EXPO_COUNT_MASK      0x00000007u
#define DPL_HDR_EXPO_SOURCE_COUNT    0x00000010u
#define DPL_HDR_EXPO_FIRST_SHIFT     8
#define DPL_HDR_EXPO_FIRST_MASK      0x00000300u
#define DPL_HDR_EXPO_SYNC            0x00001000u
#define DPL_HDR_EXPO_RESTART         0x00002000u
#define DPL_HDR_EXPO_C_MAX_SHIFT     16
#define DPL_HDR_EXPO_C_MAX_MASK      0x003F0000u
#define DPL_HDR_EXPO_RESET           0x00100011u

/* Shadow set: gain of each exposure, unsigned Q8.8 */
#define DPL_HDR_GAIN0                0x58u
#define DPL_HDR_GAIN(e)              (DPL_HDR_GAIN0 + 4u * (unsigned)(e))
#define DPL_HDR_GAIN_MASK            0x0000FFFFu
#define DPL_HDR_GAIN_ONE             0x0100u
#define DPL_HDR_GAIN_RESET           0x00000100u

/* Shadow set: weight of each exposure and level, 4 bits each, levels 0-7 then 8-15 */
#define DPL_HDR_WEIGHT0              0x68u
#define DPL_HDR_WEIGHT(e, level)     (DPL_HDR_WEIGHT0 + 8u * (unsigned)(e) + 4u * ((unsigned)(level) >> 3))
#define DPL_HDR_WEIGHT_SHIFT(level)  (4u * ((unsigned)(level) & 7u))
#define DPL_HDR_WEIGHT_ENTRY_MASK    0x0000000Fu
#define DPL_HDR_WEIGHT_RESET         0x11111111u

/* Shadow set: noise threshold of each level, 12 bits, two levels a register */
#define DPL_HDR_NOISE0               0x88u
#define DPL_HDR_NOISE(level)         (DPL_HDR_NOISE0 + 4u * ((unsigned)(level) >> 1))
#define DPL_HDR_NOISE_SHIFT(level)   (16u * ((unsigned)(level) & 1u))
#define DPL_HDR_NOISE_ENTRY_MASK     0x00000FFFu

/* Shadow set: state buffers in memory, byte addresses, 32-byte aligned */
#define DPL_HDR_STATE_BASE_LO        0xA8u
#define DPL_HDR_STATE_BASE_LO_MASK   0xFFFFFFE0u
#define DPL_HDR_STATE_BASE_HI        0xACu
#define DPL_HDR_STATE_BASE_HI_MASK   0x000000FFu
#define DPL_HDR_STATE_PITCH          0xB0u
#define DPL_HDR_STATE_PITCH_MASK     0xFFFFFFE0u
#define DPL_HDR_STATE_STRIDE         0xB4u
#define DPL_HDR_STATE_STRIDE_MASK    0x0000FFE0u
#define DPL_HDR_STATE_RING           0xB8u
#define DPL_HDR_STATE_RING_MASK      0x00000003u
#define DPL_HDR_STATE_RING_RESET     0x00000002u

/* Shadow set: output pixel */
#define DPL_HDR_OUT                  0xBCu
#define DPL_HDR_OUT_SHIFT_SHIFT      0
#define DPL_HDR_OUT_SHIFT_MASK       0x0000000Fu
#define DPL_HDR_OUT_WIDE             0x00000100u
#define DPL_HDR_OUT_RESET            0x00000000u

/* State word in memory */
#define DPL_HDR_STATE_V_MASK         0x00FFFFFFu
#define DPL_HDR_STATE_C_SHIFT        24
#define DPL_HDR_STATE_C_MASK         0x3F000000u
#define DPL_HDR_STATE_B              0x40000000u

/* Input stream */
#define DPL_HDR_LANES                4
#define DPL_HDR_TUSER_SOF            0x1u
#define DPL_HDR_TUSER_TAG_SHIFT      1
#define DPL_HDR_TUSER_TAG_MASK       0x6u

#endif
