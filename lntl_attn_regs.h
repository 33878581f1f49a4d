#ifndef LNTL_ATTN_REGS_H
#define LNTL_ATTN_REGS_H

/* REGISTER OFFSETS (bytes) */
#define LNTL_ID                          0x000u  /* RO */
#define LNTL_CTRL                        0x004u  /* RW, LOAD and FLUSH write-one pulses */
#define LNTL_STATUS                      0x008u  /* RO */
#define LNTL_DEADLINE                    0x00Cu  /* RW */
#define LNTL_LOAD_ADDR                   0x010u  /* RW */
#define LNTL_CRC_EXPECT                  0x014u  /* RW */
#define LNTL_CRC_VALUE                   0x018u  /* RO */
#define LNTL_SCRUB_INTERVAL              0x01Cu  /* RW */
#define LNTL_IRQ_STATUS                  0x020u  /* W1C */
#define LNTL_IRQ_ENABLE                  0x024u  /* RW */
#define LNTL_FRAME_SEQ                   0x028u  /* RO */
#define LNTL_LOG_COUNT                   0x080u  /* RO */
#define LNTL_LOG_DATA0                   0x084u  /* RO */
#define LNTL_LOG_DATA1                   0x088u  /* RO, a read pops the record */
#define LNTL_LOG_LOST                    0x08Cu  /* WC, any write clears */
#define LNTL_LAT_LAST                    0x0C0u  /* RO */
#define LNTL_LAT_WORST                   0x0C4u  /* RO */
#define LNTL_MAC_BUSY                    0x0C8u  /* RO */
#define LNTL_PHASE_CYCLES                0x0CCu  /* RO */
#define LNTL_FRAMES                      0x0D0u  /* RO */

/* EVENT COUNTERS, saturating, a write clears */
#define LNTL_COUNT_BASE                  0x040u
#define LNTL_COUNT(kind)                 (LNTL_COUNT_BASE + 4u * (kind))
#define LNTL_EV_KV_CE                    0u
#define LNTL_EV_KV_UE                    1u
#define LNTL_EV_KV_RETIRE                2u
#define LNTL_EV_KV_WB_DROP               3u
#define LNTL_EV_W_CE                     4u
#define LNTL_EV_W_UE                     5u
#define LNTL_EV_W_SCRUB_UE               6u
#define LNTL_EV_W_WB_DROP                7u
#define LNTL_EV_CRC_FAIL                 8u
#define LNTL_EV_AXI_ERR                  9u
#define LNTL_EV_STRAY_R                  10u
#define LNTL_EV_DEADLINE                 11u
#define LNTL_EV_SEQ_GAP                  12u
#define LNTL_EV_SEQ_FLUSH                13u
#define LNTL_EV_SEQ_BACK                 14u
#define LNTL_EV_FRAME_BAD                15u
#define LNTL_CNT_KV_CE                   0x040u
#define LNTL_CNT_KV_UE                   0x044u
#define LNTL_CNT_KV_RETIRE               0x048u
#define LNTL_CNT_KV_WB_DROP              0x04Cu
#define LNTL_CNT_W_CE                    0x050u
#define LNTL_CNT_W_UE                    0x054u
#define LNTL_CNT_W_SCRUB_UE              0x058u
#define LNTL_CNT_W_WB_DROP               0x05Cu
#define LNTL_CNT_CRC_FAIL                0x060u
#define LNTL_CNT_AXI_ERR                 0x064u
#define LNTL_CNT_STRAY_R                 0x068u
#define LNTL_CNT_DEADLINE                0x06Cu
#define LNTL_CNT_SEQ_GAP                 0x070u
#define LNTL_CNT_SEQ_FLUSH               0x074u
#define LNTL_CNT_SEQ_BACK                0x078u
#define LNTL_CNT_FRAME_BAD               0x07Cu

/* RESET VALUES */
#define LNTL_ID_VALUE                    0x4C4E0100u
#define LNTL_DEADLINE_RESET              17000u
#define LNTL_SCRUB_INTERVAL_RESET        256u

/* ID */
#define LNTL_ID_MINOR_SHIFT              0u
#define LNTL_ID_MINOR_MASK               0x000000FFu  /* release minor version */
#define LNTL_ID_MAJOR_SHIFT              8u
#define LNTL_ID_MAJOR_MASK               0x0000FF00u  /* release major version */
#define LNTL_ID_BLOCK_SHIFT              16u
#define LNTL_ID_BLOCK_MASK               0xFFFF0000u  /* block identifier */

/* CTRL */
#define LNTL_CTRL_LOAD_SHIFT             0u
#define LNTL_CTRL_LOAD_MASK              0x00000001u  /* write 1 starts a weight load */
#define LNTL_CTRL_FLUSH_SHIFT            1u
#define LNTL_CTRL_FLUSH_MASK             0x00000002u  /* write 1 flushes the cache at the next frame */
#define LNTL_CTRL_SCRUB_EN_SHIFT         2u
#define LNTL_CTRL_SCRUB_EN_MASK          0x00000004u

/* STATUS */
#define LNTL_STATUS_WEIGHTS_VALID_SHIFT  0u
#define LNTL_STATUS_WEIGHTS_VALID_MASK   0x00000001u
#define LNTL_STATUS_LOAD_BUSY_SHIFT      1u
#define LNTL_STATUS_LOAD_BUSY_MASK       0x00000002u
#define LNTL_STATUS_LOAD_FAILED_SHIFT    2u
#define LNTL_STATUS_LOAD_FAILED_MASK     0x00000004u
#define LNTL_STATUS_BYPASS_SHIFT         3u
#define LNTL_STATUS_BYPASS_MASK          0x00000008u
#define LNTL_STATUS_FRAME_BUSY_SHIFT     4u
#define LNTL_STATUS_FRAME_BUSY_MASK      0x00000010u
#define LNTL_STATUS_LOAD_PENDING_SHIFT   5u
#define LNTL_STATUS_LOAD_PENDING_MASK    0x00000020u

/* OTHER FIELDS */
#define LNTL_DEADLINE_CYCLES_SHIFT       0u
#define LNTL_DEADLINE_CYCLES_MASK        0x000FFFFFu
#define LNTL_LOAD_ADDR_ADDR_SHIFT        5u
#define LNTL_LOAD_ADDR_ADDR_MASK         0xFFFFFFE0u  /* 32-byte aligned */
#define LNTL_SCRUB_INTERVAL_CYCLES_SHIFT 0u
#define LNTL_SCRUB_INTERVAL_CYCLES_MASK  0x0000FFFFu
#define LNTL_FRAME_SEQ_SEQ_SHIFT         0u
#define LNTL_FRAME_SEQ_SEQ_MASK          0x0000FFFFu
#define LNTL_LOG_COUNT_COUNT_SHIFT       0u
#define LNTL_LOG_COUNT_COUNT_MASK        0x0000001Fu
#define LNTL_LAT_LAST_CYCLES_SHIFT       0u
#define LNTL_LAT_LAST_CYCLES_MASK        0x000FFFFFu
#define LNTL_LAT_WORST_CYCLES_SHIFT      0u
#define LNTL_LAT_WORST_CYCLES_MASK       0x000FFFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define LNTL_IRQ_ERROR_SHIFT             0u
#define LNTL_IRQ_ERROR_MASK              0x00000001u  /* any event counted */
#define LNTL_IRQ_LOAD_DONE_SHIFT         1u
#define LNTL_IRQ_LOAD_DONE_MASK          0x00000002u  /* load completed with a matching CRC */
#define LNTL_IRQ_LOAD_FAIL_SHIFT         2u
#define LNTL_IRQ_LOAD_FAIL_MASK          0x00000004u  /* load failed */
#define LNTL_IRQ_BYPASS_SHIFT            3u
#define LNTL_IRQ_BYPASS_MASK             0x00000008u  /* bypass entered */
#define LNTL_IRQ_FRAME_SHIFT             4u
#define LNTL_IRQ_FRAME_MASK              0x00000010u  /* a mask slot was written */

/* LOG_DATA0 */
#define LNTL_LOG_DATA0_LAYER_SHIFT       0u
#define LNTL_LOG_DATA0_LAYER_MASK        0x00000003u
#define LNTL_LOG_DATA0_WORD_SHIFT        4u
#define LNTL_LOG_DATA0_WORD_MASK         0x00000030u
#define LNTL_LOG_DATA0_KIND_SHIFT        8u
#define LNTL_LOG_DATA0_KIND_MASK         0x00000F00u  /* LNTL_EV_* value */
#define LNTL_LOG_DATA0_WHERE_SHIFT       12u
#define LNTL_LOG_DATA0_WHERE_MASK        0x01FFF000u
#define LNTL_LOG_DATA0_VALID_SHIFT       31u
#define LNTL_LOG_DATA0_VALID_MASK        0x80000000u

/* LOG_DATA1 */
#define LNTL_LOG_DATA1_SEQ_SHIFT         0u
#define LNTL_LOG_DATA1_SEQ_MASK          0x0000FFFFu
#define LNTL_LOG_DATA1_VALID_SHIFT       31u
#define LNTL_LOG_DATA1_VALID_MASK        0x80000000u

#endif
