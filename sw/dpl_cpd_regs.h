/* Dipolog-ISP color-polarization demosaic register map */

#ifndef DPL_CPD_REGS_H
#define DPL_CPD_REGS_H

/* Identification */
#define DPL_CPD_ID                   0x00u
#define DPL_CPD_ID_VALUE             0x43504401u
#define DPL_CPD_VERSION              0x04u
#define DPL_CPD_VERSION_MAJOR_SHIFT  16
#define DPL_CPD_VERSION_MAJOR_MASK   0xFFFF0000u
#define DPL_CPD_VERSION_MINOR_MASK   0x0000FFFFu
#define DPL_CPD_VERSION_MAJOR        1u
#define DPL_CPD_VERSION_MINOR        1u
#define DPL_CPD_VERSION_VALUE        ((DPL_CPD_VERSION_MAJOR << DPL_CPD_VERSION_MAJOR_SHIFT) | DPL_CPD_VERSION_MINOR)

/* Control */
#define DPL_CPD_CTRL                 0x08u
#define DPL_CPD_CTRL_ENABLE          0x00000001u
#define DPL_CPD_COMMIT               0x0Cu
#define DPL_CPD_COMMIT_GO            0x00000001u

/* Status */
#define DPL_CPD_STATUS               0x10u
#define DPL_CPD_STATUS_IDLE          0x00000001u
#define DPL_CPD_STATUS_PENDING       0x00000002u
#define DPL_CPD_STATUS_FRAME_SHIFT   16
#define DPL_CPD_STATUS_FRAME_MASK    0xFFFF0000u

/* Interrupts */
#define DPL_CPD_IRQ_STATUS           0x14u
#define DPL_CPD_IRQ_ENABLE           0x18u
#define DPL_CPD_IRQ_FRAME_DONE       0x00000001u
#define DPL_CPD_IRQ_GEOM_ERR         0x00000002u
#define DPL_CPD_IRQ_COMMIT_TAKEN     0x00000004u
#define DPL_CPD_IRQ_ALL              0x00000007u

/* Geometry errors */
#define DPL_CPD_ERR                  0x1Cu
#define DPL_CPD_ERR_SHORT_LINE       0x00000002u
#define DPL_CPD_ERR_LONG_LINE        0x00000004u
#define DPL_CPD_ERR_MISSING_EOL      0x00000008u
#define DPL_CPD_ERR_EARLY_SOF        0x00000010u
#define DPL_CPD_ERR_EXTRA_LINES      0x00000020u
#define DPL_CPD_ERR_NO_SOF           0x00000040u
#define DPL_CPD_ERR_ALL              0x0000007Eu
#define DPL_CPD_ERR_FIRST            0x20u
#define DPL_CPD_ERR_FIRST_CODE_MASK  0x0000000Fu
#define DPL_CPD_ERR_FIRST_FRAME_SHIFT 16
#define DPL_CPD_ERR_FIRST_FRAME_MASK 0xFFFF0000u
#define DPL_CPD_FRAME_COUNT          0x24u
#define DPL_CPD_FRAME_COUNT_MASK     0x0000FFFFu

/* Shadow set: geometry */
#define DPL_CPD_GEOM                 0x40u
#define DPL_CPD_GEOM_WIDTH_SHIFT     0
#define DPL_CPD_GEOM_WIDTH_MASK      0x00001FFFu
#define DPL_CPD_GEOM_HEIGHT_SHIFT    16
#define DPL_CPD_GEOM_HEIGHT_MASK     0x3FFF0000u
#define DPL_CPD_GEOM_RESET           0x00080040u

/* Shadow set: format */
#define DPL_CPD_FORMAT               0x44u
#define DPL_CPD_FORMAT_BITS_SHIFT    0
#define DPL_CPD_FORMAT_BITS_MASK     0x00000003u
#define DPL_CPD_FORMAT_BITS_8        0u
#define DPL_CPD_FORMAT_BITS_10       1u
#define DPL_CPD_FORMAT_BITS_12       2u
#define DPL_CPD_FORMAT_MODE          0x00000010u
#define DPL_CPD_FORMAT_RESET         0x00000002u

/* Shadow set: channel map, code 4 * quadrant + angle for each 4x4 position */
#define DPL_CPD_MAP0                 0x48u
#define DPL_CPD_MAP1                 0x4Cu
#define DPL_CPD_MAP0_RESET           0x47035612u
#define DPL_CPD_MAP1_RESET           0xCF8BDE9Au
#define DPL_CPD_MAP_CODE_MASK        0x0000000Fu
#define DPL_CPD_MAP_REG(x, y)        (DPL_CPD_MAP0 + 4u * ((unsigned)(y) >> 1))
#define DPL_CPD_MAP_SHIFT(x, y)      (4u * ((4u * ((unsigned)(y) & 1u)) + (unsigned)(x)))
#define DPL_CPD_CODE(q, a)           (4u * (unsigned)(q) + (unsigned)(a))
#define DPL_CPD_QUAD_R               0u
#define DPL_CPD_QUAD_GR              1u
#define DPL_CPD_QUAD_GB              2u
#define DPL_CPD_QUAD_B               3u
#define DPL_CPD_ANGLE_0              0u
#define DPL_CPD_ANGLE_45             1u
#define DPL_CPD_ANGLE_90             2u
#define DPL_CPD_ANGLE_135            3u

/* Shadow set: black level per quadrant */
#define DPL_CPD_BLACK0               0x50u
#define DPL_CPD_BLACK1               0x54u
#define DPL_CPD_BLACK_LO_SHIFT       0
#define DPL_CPD_BLACK_HI_SHIFT       16
#define DPL_CPD_BLACK_MASK           0x00000FFFu

/* Shadow set: white balance, unsigned Q1.15 */
#define DPL_CPD_WB0                  0x58u
#define DPL_CPD_WB1                  0x5Cu
#define DPL_CPD_WB_LO_SHIFT          0
#define DPL_CPD_WB_HI_SHIFT          16
#define DPL_CPD_WB_MASK              0x0000FFFFu
#define DPL_CPD_WB_ONE               0x8000u
#define DPL_CPD_WB0_RESET            0x80008000u
#define DPL_CPD_WB1_RESET            0x00008000u

/* Output stream */
#define DPL_CPD_LANES                4
#define DPL_CPD_COMPONENTS           9
#define DPL_CPD_TUSER_SOF            0x001u
#define DPL_CPD_TUSER_SAT(i)         (1u << (2u * (unsigned)(i) + 1u))
#define DPL_CPD_TUSER_BLACK(i)       (1u << (2u * (unsigned)(i) + 2u))

#endif
