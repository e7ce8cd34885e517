/* Dipolog-ISP register map */

#ifndef DPL_REGS_H
#define DPL_REGS_H

/* Identification and control */
#define DPL_ID                  0x00000u
#define DPL_ID_VALUE            0x44504C01u
#define DPL_CTRL                0x00004u
#define DPL_CTRL_ENABLE         0x00000001u
#define DPL_COMMIT              0x00008u
#define DPL_COMMIT_GO           0x00000001u

/* Status */
#define DPL_STATUS              0x0000Cu
#define DPL_STATUS_IDLE         0x00000001u
#define DPL_STATUS_PENDING      0x00000002u
#define DPL_STATUS_STS_OVERRUN  0x00000004u
#define DPL_STATUS_SLOT_SHIFT   4
#define DPL_STATUS_SLOT_MASK    0x00000030u
#define DPL_STATUS_CAL_BUSY     0x00000100u
#define DPL_STATUS_DEFECT_BUSY  0x00000200u
#define DPL_STATUS_TONE_BUSY    0x00000400u
#define DPL_STATUS_CAL_WR_BANK  0x00001000u
#define DPL_STATUS_DEFECT_WR_BANK 0x00002000u
#define DPL_STATUS_TONE_WR_BANK 0x00004000u
#define DPL_STATUS_FRAME_SHIFT  16
#define DPL_STATUS_FRAME_MASK   0xFFFF0000u

/* Interrupts */
#define DPL_IRQ_STATUS          0x00010u
#define DPL_IRQ_ENABLE          0x00014u
#define DPL_IRQ_FRAME_DONE      0x00000001u
#define DPL_IRQ_GEOM_ERR        0x00000002u
#define DPL_IRQ_DMA_ERR         0x00000004u
#define DPL_IRQ_COMMIT_TAKEN    0x00000008u

/* Errors */
#define DPL_ERR                 0x00018u
#define DPL_ERR_SHORT_LINE      0x00000002u
#define DPL_ERR_LONG_LINE       0x00000004u
#define DPL_ERR_MISSING_EOL     0x00000008u
#define DPL_ERR_EARLY_SOF       0x00000010u
#define DPL_ERR_EXTRA_LINES     0x00000020u
#define DPL_ERR_NO_SOF          0x00000040u
#define DPL_ERR_DMA_RESP        0x00000100u
#define DPL_ERR_TABLE_BUSY      0x00000200u
#define DPL_ERR_FIRST           0x0001Cu
#define DPL_ERR_FIRST_CODE_MASK 0x0000000Fu
#define DPL_ERR_FIRST_FRAME_SHIFT 16
#define DPL_DMA_ERR_FRAME       0x00020u

/* Counters */
#define DPL_FRAME_COUNT         0x00024u
#define DPL_SAT_COUNT           0x00028u
#define DPL_CLAMP_COUNT         0x0002Cu

/* Statistics hand-over */
#define DPL_STS_RELEASE         0x00030u
#define DPL_STS_INFO            0x00034u
#define DPL_STS_INFO_FRAME_MASK 0x0000FFFFu
#define DPL_STS_INFO_PUBLISHED  0x00010000u

/* Release */
#define DPL_VERSION             0x00038u
#define DPL_VERSION_MAJOR_SHIFT 16
#define DPL_VERSION_MAJOR_MASK  0xFFFF0000u
#define DPL_VERSION_MINOR_MASK  0x0000FFFFu
#define DPL_VERSION_MAJOR       1u
#define DPL_VERSION_MINOR       2u
#define DPL_VERSION_VALUE       ((DPL_VERSION_MAJOR << DPL_VERSION_MAJOR_SHIFT) | DPL_VERSION_MINOR)

/* Shadow set: geometry */
#define DPL_GEOM_SIZE           0x00040u
#define DPL_GEOM_WIDTH_SHIFT    0
#define DPL_GEOM_WIDTH_MASK     0x00001FFFu
#define DPL_GEOM_HEIGHT_SHIFT   16
#define DPL_GEOM_HEIGHT_MASK    0x3FFF0000u
#define DPL_GEOM_ROI            0x00044u
#define DPL_GEOM_X0_SHIFT       0
#define DPL_GEOM_X0_MASK        0x00001FFFu
#define DPL_GEOM_Y0_SHIFT       16
#define DPL_GEOM_Y0_MASK        0x1FFF0000u

/* Shadow set: format */
#define DPL_FORMAT              0x00048u
#define DPL_FORMAT_BITS_SHIFT   0
#define DPL_FORMAT_BITS_MASK    0x00000003u
#define DPL_FORMAT_BITS_8       0u
#define DPL_FORMAT_BITS_10      1u
#define DPL_FORMAT_BITS_12      2u
#define DPL_FORMAT_LAYOUT_SHIFT 4
#define DPL_FORMAT_LAYOUT_MASK  0x00000FF0u
#define DPL_FORMAT_DMS_SHIFT    12
#define DPL_FORMAT_DMS_MASK     0x00003000u
#define DPL_FORMAT_DMS_BILINEAR 0u
#define DPL_FORMAT_DMS_EDGE     1u
#define DPL_FORMAT_DMS_SUPER    2u
#define DPL_FORMAT_HALF         0x00010000u

/* Orientation codes of the layout fields */
#define DPL_ORI_0               0u
#define DPL_ORI_45              1u
#define DPL_ORI_90              2u
#define DPL_ORI_135             3u

/* Shadow set: black level */
#define DPL_BLACK_0_45          0x0004Cu
#define DPL_BLACK_90_135        0x00050u
#define DPL_BLACK_LO_SHIFT      0
#define DPL_BLACK_HI_SHIFT      16
#define DPL_BLACK_MASK          0x00000FFFu

/* Shadow set: calibration */
#define DPL_CAL                 0x00054u
#define DPL_CAL_KNOTS_X_SHIFT   0
#define DPL_CAL_KNOTS_X_MASK    0x0000003Fu
#define DPL_CAL_KNOTS_Y_SHIFT   8
#define DPL_CAL_KNOTS_Y_MASK    0x00003F00u
#define DPL_CAL_SPACING_SHIFT   16
#define DPL_CAL_SPACING_MASK    0x01FF0000u
#define DPL_CAL_BANK            0x10000000u
#define DPL_CAL_BYPASS          0x80000000u

/* Shadow set: polarization, demosaic, defects, map, statistics, DMA */
#define DPL_POL_FLOOR           0x00058u
#define DPL_POL_FLOOR_MASK      0x0003FFFFu
#define DPL_DMS_RATIO           0x0005Cu
#define DPL_DMS_RATIO_MASK      0x000000FFu
#define DPL_DPC                 0x00060u
#define DPL_DPC_STATIC_EN       0x00000001u
#define DPL_DPC_DYNAMIC_EN      0x00000002u
#define DPL_DPC_BANK            0x00000010u
#define DPL_DPC_COUNT_SHIFT     16
#define DPL_DPC_COUNT_MASK      0x1FFF0000u
#define DPL_DPC_THRESH          0x00064u
#define DPL_DPC_HOT_SHIFT       0
#define DPL_DPC_COLD_SHIFT      16
#define DPL_DPC_THRESH_MASK     0x00000FFFu
#define DPL_MAP                 0x00068u
#define DPL_MAP_GAIN_SHIFT      0
#define DPL_MAP_GAIN_MASK       0x000000FFu
#define DPL_MAP_SHIFT_SHIFT     8
#define DPL_MAP_SHIFT_MASK      0x00000F00u
#define DPL_MAP_TONE_BANK       0x00010000u
#define DPL_STS_THRESH          0x0006Cu
#define DPL_STS_THRESH_MASK     0x0000FFFFu
#define DPL_BURST_AGE           0x00070u
#define DPL_BURST_AGE_MASK      0x000000FFu

/* Shadow set: plane slots */
#define DPL_PLANES              5
#define DPL_PLANE_BASE(p)       (0x00100u + 0x20u * (unsigned)(p))
#define DPL_PLANE_FMT(p)        (DPL_PLANE_BASE(p) + 0x00u)
#define DPL_PLANE_ADDR_LO(p)    (DPL_PLANE_BASE(p) + 0x04u)
#define DPL_PLANE_ADDR_HI(p)    (DPL_PLANE_BASE(p) + 0x08u)
#define DPL_PLANE_STRIDE(p)     (DPL_PLANE_BASE(p) + 0x0Cu)
#define DPL_PLANE_PITCH(p)      (DPL_PLANE_BASE(p) + 0x10u)
#define DPL_PLANE_FMT_MASK      0x0000000Fu
#define DPL_PLANE_STRIDE_MASK   0x00FFFFE0u
#define DPL_PLANE_ALIGN_MASK    0xFFFFFFE0u
#define DPL_PLANE_ADDR_HI_MASK  0x000000FFu
#define DPL_FMT_OFF             0u
#define DPL_FMT_S0              1u
#define DPL_FMT_S1              2u
#define DPL_FMT_S2              3u
#define DPL_FMT_DOLP8           4u
#define DPL_FMT_DOLP16          5u
#define DPL_FMT_AOLP8           6u
#define DPL_FMT_AOLP16          7u
#define DPL_FMT_RGB             8u

/* Table windows */
#define DPL_TONE_WIN            0x01000u
#define DPL_TONE_ENTRY(i)       (DPL_TONE_WIN + 4u * (unsigned)(i))
#define DPL_DEFECT_WIN          0x04000u
#define DPL_DEFECT_ENTRY(i)     (DPL_DEFECT_WIN + 4u * (unsigned)(i))
#define DPL_DEFECT_X_MASK       0x00001FFFu
#define DPL_DEFECT_Y_SHIFT      13
#define DPL_CAL_WIN             0x10000u
#define DPL_CAL_KNOT_STRIDE     33u
#define DPL_CAL_WORD(kx, ky, w) (DPL_CAL_WIN + 32u * ((unsigned)(ky) * DPL_CAL_KNOT_STRIDE + (unsigned)(kx)) + 4u * (unsigned)(w))
#define DPL_CAL_WORDS           6
#define DPL_STS_WIN             0x20000u
#define DPL_STS_WORD(t, w)      (DPL_STS_WIN + 256u * (unsigned)(t) + 4u * (unsigned)(w))
#define DPL_STS_S0_LO           0
#define DPL_STS_S0_HI           1
#define DPL_STS_DOLP_LO         2
#define DPL_STS_DOLP_HI         3
#define DPL_STS_COUNT           4
#define DPL_STS_HIST(b)         (8 + (b))
#define DPL_STS_BINS            32

/* Plane encodings */
#define DPL_AOLP16_INVALID      0xFFFFu
#define DPL_AOLP8_INVALID       0xFFu
#define DPL_RGB_FLAG_SAT        0x01000000u
#define DPL_RGB_FLAG_CLAMP      0x02000000u
#define DPL_RGB_FLAG_FLOOR      0x04000000u
#define DPL_RGB_FLAG_PAD        0x08000000u

#endif
