/* Alrescha-VENC register map, byte offsets from the block's register base */
#ifndef ALR_VENC_REGS_H
#define ALR_VENC_REGS_H

#include <stdint.h>

#define ALR_REG_ID              0x000u /* RO 0x414C5256 */
#define ALR_REG_VERSION         0x004u /* RO */
#define ALR_REG_CTRL            0x008u /* RW, live; ROW_SYNC sampled at frame start */
#define ALR_REG_CMD             0x00Cu /* WO pulses, reads 0 */
#define ALR_REG_STATUS          0x010u /* RO */
#define ALR_REG_IRQ_STATUS      0x014u /* W1C */
#define ALR_REG_IRQ_ENABLE      0x018u /* RW */
#define ALR_REG_ERR_STATUS      0x01Cu /* W1C */
#define ALR_REG_FRAME_COUNT     0x020u /* RO */
#define ALR_REG_LAST_FRAME_BITS 0x024u /* RO */
#define ALR_REG_MAX_SLOT        0x028u /* RO, any write clears */
#define ALR_REG_POC             0x02Cu /* RO */
#define ALR_REG_ROW_STATUS      0x030u /* RO */

/* Shadowed: copied to the active set when a frame starts */
#define ALR_REG_PIC_SIZE        0x040u
#define ALR_REG_CONF_WIN        0x044u
#define ALR_REG_FORMAT          0x048u
#define ALR_REG_QP              0x04Cu
#define ALR_REG_RC_MODE         0x050u
#define ALR_REG_RC_FRAME_BITS   0x054u
#define ALR_REG_RC_CTU_BITS     0x058u
#define ALR_REG_RC_PEAK_BITS    0x05Cu
#define ALR_REG_GOP             0x060u
#define ALR_REG_CODING          0x064u
#define ALR_REG_SRC_Y_LO        0x080u
#define ALR_REG_SRC_Y_HI        0x084u
#define ALR_REG_SRC_C_LO        0x088u
#define ALR_REG_SRC_C_HI        0x08Cu
#define ALR_REG_SRC_STRIDE      0x090u
#define ALR_REG_REC0_Y_LO       0x0A0u
#define ALR_REG_REC0_Y_HI       0x0A4u
#define ALR_REG_REC0_C_LO       0x0A8u
#define ALR_REG_REC0_C_HI       0x0ACu
#define ALR_REG_REC1_Y_LO       0x0B0u
#define ALR_REG_REC1_Y_HI       0x0B4u
#define ALR_REG_REC1_C_LO       0x0B8u
#define ALR_REG_REC1_C_HI       0x0BCu
#define ALR_REG_REC_STRIDE      0x0C0u
#define ALR_REG_MV0_LO          0x0D0u
#define ALR_REG_MV0_HI          0x0D4u
#define ALR_REG_MV1_LO          0x0D8u
#define ALR_REG_MV1_HI          0x0DCu
#define ALR_REG_MV_STRIDE       0x0E0u
#define ALR_REG_ROI_LO          0x0F0u
#define ALR_REG_ROI_HI          0x0F4u
#define ALR_REG_ROI_STRIDE      0x0F8u
#define ALR_REG_RING_LO         0x100u
#define ALR_REG_RING_HI         0x104u
#define ALR_REG_RING_SIZE       0x108u /* bytes, multiple of 16 */
#define ALR_REG_RING_RDPTR      0x10Cu /* RW, live, byte offset below RING_SIZE */
#define ALR_REG_RING_WRPTR      0x110u /* RO */

/* CTRL */
#define ALR_CTRL_ENABLE         (1u << 0)
#define ALR_CTRL_ROW_SYNC       (1u << 1)

/* CMD */
#define ALR_CMD_START           (1u << 0)
#define ALR_CMD_FORCE_IDR       (1u << 1)
#define ALR_CMD_SOFT_RESET      (1u << 2)

/* STATUS */
#define ALR_STATUS_BUSY         (1u << 0)
#define ALR_STATUS_PENDING      (1u << 1)
#define ALR_STATUS_SRC_OPEN_SHIFT 2
#define ALR_STATUS_SRC_OPEN_MASK  (3u << 2)
#define ALR_STATUS_CLEARING     (1u << 4)
#define ALR_STATUS_SRC_SEQ(v)   (((uint32_t)(v) >> 8) & 0xFFu)
#define ALR_STATUS_BOUND_SEQ(v) (((uint32_t)(v) >> 16) & 0xFFu)

/* IRQ_STATUS and IRQ_ENABLE */
#define ALR_IRQ_FRAME_DONE      (1u << 0)
#define ALR_IRQ_ROW_DONE        (1u << 1)
#define ALR_IRQ_ERROR           (1u << 2)

/* ERR_STATUS */
#define ALR_ERR_AXI_READ        (1u << 0)
#define ALR_ERR_AXI_WRITE       (1u << 1)
#define ALR_ERR_SRC_OVERRUN     (1u << 2)
#define ALR_ERR_DOORBELL        (1u << 3)
#define ALR_ERR_RING_WRITE      (1u << 4)

/* POC */
#define ALR_POC_VALUE(v)        ((uint32_t)(v) & 0xFFFFu)
#define ALR_POC_IDR             (1u << 16)
#define ALR_POC_REC_SEL         (1u << 17)

/* ROW_STATUS */
#define ALR_ROW_DONE_COUNT(v)   ((uint32_t)(v) & 0x3Fu)
#define ALR_ROW_NEXT(v)         (((uint32_t)(v) >> 8) & 0x3Fu)
#define ALR_ROW_READY(v)        (((uint32_t)(v) >> 16) & 0x3Fu)

/* PIC_SIZE: luma width and height, multiples of 8 up to 1920x1088 */
#define ALR_PIC_WIDTH(w)        ((uint32_t)(w) & 0x7FFu)
#define ALR_PIC_HEIGHT(h)       (((uint32_t)(h) & 0x7FFu) << 16)

/* CONF_WIN: luma samples cropped at the right and bottom, even values */
#define ALR_CONF_RIGHT(n)       ((uint32_t)(n) & 0xFFu)
#define ALR_CONF_BOTTOM(n)      (((uint32_t)(n) & 0xFFu) << 16)

/* FORMAT */
#define ALR_FORMAT_P010         (1u << 0)

/* QP: signed 7-bit fields */
#define ALR_QP_INIT(q)          ((uint32_t)(q) & 0x7Fu)
#define ALR_QP_MIN(q)           (((uint32_t)(q) & 0x7Fu) << 8)
#define ALR_QP_MAX(q)           (((uint32_t)(q) & 0x7Fu) << 16)

/* RC_MODE */
#define ALR_RC_FIXED            0u
#define ALR_RC_CBR              1u
#define ALR_RC_VBR              2u
#define ALR_RC_AQ_EN            (1u << 4)
#define ALR_RC_ROI_EN           (1u << 5)
#define ALR_RC_QG_DEPTH(d)      (((uint32_t)(d) & 3u) << 8)

/* GOP */
#define ALR_GOP_IDR_PERIOD(n)   ((uint32_t)(n) & 0xFFFFu)
#define ALR_GOP_REFRESH_WIDTH(n) (((uint32_t)(n) & 0x3Fu) << 16)

/* CODING */
#define ALR_CODING_SAO_EN       (1u << 0)
#define ALR_CODING_DBK_EN       (1u << 1)
#define ALR_CODING_AMP_EN       (1u << 2)
#define ALR_CODING_TMVP_EN      (1u << 3)
#define ALR_CODING_STREAM_EN    (1u << 4)
#define ALR_CODING_RING_EN      (1u << 5)

#endif
