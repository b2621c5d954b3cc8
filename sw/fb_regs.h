#ifndef FB_REGS_H
#define FB_REGS_H

/* byte offsets from the APB base */

#define FB_ID                   0x000u
#define FB_BUILD                0x004u
#define FB_CTRL                 0x008u
#define FB_STATUS               0x00Cu
#define FB_IRQ_STATUS           0x010u
#define FB_IRQ_ENABLE           0x014u
#define FB_FRAME_SIZE           0x020u
#define FB_FRAME_FMT            0x024u
#define FB_SRC_BASE_LO          0x030u
#define FB_SRC_BASE_HI          0x034u
#define FB_SRC_STRIDE           0x038u
#define FB_SRC_FMT              0x03Cu
#define FB_DST_BASE_LO          0x040u
#define FB_DST_BASE_HI          0x044u
#define FB_DST_STRIDE           0x048u
#define FB_DST_FMT              0x04Cu
#define FB_NEAR                 0x050u
#define FB_BUDGET               0x054u
#define FB_RATE                 0x058u
#define FB_RATE_THRESH          0x05Cu
#define FB_THRESH_A             0x060u
#define FB_THRESH_B             0x064u
#define FB_ENC_LINES            0x080u
#define FB_DEC_LINES            0x084u
#define FB_ENC_FRAMES           0x088u
#define FB_DEC_FRAMES           0x08Cu
#define FB_RAW_LINES            0x090u
#define FB_CRC_ERRORS           0x094u
#define FB_HDR_ERRORS           0x098u
#define FB_LOST_LINES           0x09Cu
#define FB_CONCEALED_LINES      0x0A0u
#define FB_RD_ERRORS            0x0A4u
#define FB_WR_ERRORS            0x0A8u
#define FB_SYNC_ERRORS          0x0ACu
#define FB_NEAR_MAX_SEEN        0x0B0u

/* plane bases of components 1 and 2, unmapped when BUILD.COLOR is 0 */
#define FB_SRC_BASE1_LO         0x0C0u
#define FB_SRC_BASE1_HI         0x0C4u
#define FB_SRC_BASE2_LO         0x0C8u
#define FB_SRC_BASE2_HI         0x0CCu
#define FB_DST_BASE1_LO         0x0D0u
#define FB_DST_BASE1_HI         0x0D4u
#define FB_DST_BASE2_LO         0x0D8u
#define FB_DST_BASE2_HI         0x0DCu

#define FB_ID_VALUE             0x46424C53u

/* field access: FB_GET(value, FIELD) and FB_SET(FIELD, x) */
#define FB_GET(value, field)    (((value) >> field##_SHIFT) & field##_MASK)
#define FB_SET(field, x)        (((uint32_t)(x) & field##_MASK) << field##_SHIFT)

#define FB_BUILD_LANES_SHIFT            0
#define FB_BUILD_LANES_MASK             0xFu
#define FB_BUILD_COLOR                  (1u << 4)
#define FB_BUILD_MAX_BITS_SHIFT         8
#define FB_BUILD_MAX_BITS_MASK          0x1Fu
#define FB_BUILD_ADDR_W_SHIFT           16
#define FB_BUILD_ADDR_W_MASK            0xFFu
#define FB_BUILD_VERSION_SHIFT          24
#define FB_BUILD_VERSION_MASK           0xFFu

#define FB_CTRL_ENC_EN                  (1u << 0)
#define FB_CTRL_DEC_EN                  (1u << 1)

#define FB_STATUS_ENC_BUSY              (1u << 0)
#define FB_STATUS_DEC_BUSY              (1u << 1)
#define FB_STATUS_ENC_IDLE              (1u << 2)
#define FB_STATUS_DEC_IDLE              (1u << 3)
#define FB_STATUS_ENC_CFG_ERR           (1u << 4)

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define FB_IRQ_ENC_FRAME                (1u << 0)
#define FB_IRQ_DEC_FRAME                (1u << 1)
#define FB_IRQ_CRC_ERR                  (1u << 2)
#define FB_IRQ_LOST                     (1u << 3)
#define FB_IRQ_AXI_ERR                  (1u << 4)
#define FB_IRQ_CFG_ERR                  (1u << 5)
#define FB_IRQ_SYNC_ERR                 (1u << 6)
#define FB_IRQ_HDR_ERR                  (1u << 7)

#define FB_FRAME_SIZE_WIDTH_SHIFT       0
#define FB_FRAME_SIZE_WIDTH_MASK        0x1FFFu
#define FB_FRAME_SIZE_HEIGHT_SHIFT      16
#define FB_FRAME_SIZE_HEIGHT_MASK       0xFFFu
#define FB_FRAME_FMT_BITS_SHIFT         0
#define FB_FRAME_FMT_BITS_MASK          0x1Fu
#define FB_FRAME_FMT_MODE_SHIFT         8
#define FB_FRAME_FMT_MODE_MASK          0x3u
#define FB_MODE_GRAY                    0u
#define FB_MODE_COMP3                   1u
#define FB_MODE_XFORM                   2u

/* base and stride registers: bits [4:0] read as zero */
#define FB_ADDRESS_ALIGN                32u

#define FB_FMT_CONTAINER_SHIFT          0
#define FB_FMT_CONTAINER_MASK           0x3u
#define FB_CONTAINER_8                  0u
#define FB_CONTAINER_10                 1u
#define FB_CONTAINER_12                 2u
#define FB_CONTAINER_16                 3u

#define FB_NEAR_CEILING_SHIFT           0
#define FB_NEAR_CEILING_MASK            0xFu
#define FB_NEAR_LOCK_SHIFT              8
#define FB_NEAR_LOCK_MASK               0xFFu

#define FB_BUDGET_BITS_SHIFT            0
#define FB_BUDGET_BITS_MASK             0xFFFFu
#define FB_BUDGET_RESTART_SHIFT         16
#define FB_BUDGET_RESTART_MASK          0xFFu

#define FB_RATE_ENABLE                  (1u << 0)
#define FB_RATE_WATERMARK_SHIFT         8
#define FB_RATE_WATERMARK_MASK          0xFFu
#define FB_RATE_THRESH_LOWER_SHIFT      0
#define FB_RATE_THRESH_LOWER_MASK       0xFFFFu
#define FB_RATE_THRESH_UPPER_SHIFT      16
#define FB_RATE_THRESH_UPPER_MASK       0xFFFFu

/* a threshold of zero selects the default for BITS */
#define FB_THRESH_A_T1_SHIFT            0
#define FB_THRESH_A_T1_MASK             0xFFFFu
#define FB_THRESH_A_T2_SHIFT            16
#define FB_THRESH_A_T2_MASK             0xFFFFu
#define FB_THRESH_B_T3_SHIFT            0
#define FB_THRESH_B_T3_MASK             0xFFFFu

#define FB_NEAR_MAX_SEEN_SHIFT          0
#define FB_NEAR_MAX_SEEN_MASK           0xFu

#endif
