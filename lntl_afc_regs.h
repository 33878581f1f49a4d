#ifndef LNTL_AFC_REGS_H
#define LNTL_AFC_REGS_H

/* REGISTER OFFSETS (bytes) */
#define LNTL_AFC_ID                          0x000u  /* RO */
#define LNTL_AFC_CTRL                        0x004u  /* RW, RESTORE bits write-one requests */
#define LNTL_AFC_STATUS                      0x008u  /* RO */
#define LNTL_AFC_DELAY                       0x00Cu  /* RW, 1 to 64, else PSLVERR */
#define LNTL_AFC_MU_SHIFT                    0x010u  /* RW */
#define LNTL_AFC_DELTA                       0x014u  /* RW */
#define LNTL_AFC_PROBE_SEED                  0x018u  /* RW, a write reseeds at the next tick */
#define LNTL_AFC_PROBE_RATIO                 0x01Cu  /* RW */
#define LNTL_AFC_PROBE_MIN                   0x020u  /* RW */
#define LNTL_AFC_PROBE_MAX                   0x024u  /* RW */
#define LNTL_AFC_ENV_SHIFT                   0x028u  /* RW */
#define LNTL_AFC_PREFILL                     0x02Cu  /* RW, 0 to 64, else PSLVERR */
#define LNTL_AFC_POW_SHIFT                   0x030u  /* RW */
#define LNTL_AFC_DIV_SHIFT                   0x034u  /* RW */
#define LNTL_AFC_DIV_FLOOR                   0x038u  /* RW */
#define LNTL_AFC_DIV_HOLD                    0x03Cu  /* RW */
#define LNTL_AFC_SNAP_INTERVAL               0x040u  /* RW */
#define LNTL_AFC_IRQ_STATUS                  0x044u  /* W1C */
#define LNTL_AFC_IRQ_ENABLE                  0x048u  /* RW */
#define LNTL_AFC_COEF_ADDR                   0x04Cu  /* RW */
#define LNTL_AFC_COEF_DATA                   0x050u  /* RW, waits during a pass, moves COEF_ADDR on by one */
#define LNTL_AFC_TICKS                       0x060u  /* RO, counters saturate and clear on reset only */
#define LNTL_AFC_UNDERRUN                    0x064u  /* RO */
#define LNTL_AFC_DIVERGE0                    0x068u  /* RO */
#define LNTL_AFC_DIVERGE1                    0x06Cu  /* RO */
#define LNTL_AFC_SAT                         0x070u  /* RO */
#define LNTL_AFC_CLIP                        0x074u  /* RO */
#define LNTL_AFC_PY0                         0x080u  /* RO */
#define LNTL_AFC_PE0                         0x084u  /* RO */
#define LNTL_AFC_PY1                         0x088u  /* RO */
#define LNTL_AFC_PE1                         0x08Cu  /* RO */

/* PER CHANNEL */
#define LNTL_AFC_DIVERGE(channel)            (LNTL_AFC_DIVERGE0 + 4u * (channel))
#define LNTL_AFC_PY(channel)                 (LNTL_AFC_PY0 + 8u * (channel))
#define LNTL_AFC_PE(channel)                 (LNTL_AFC_PE0 + 8u * (channel))

/* RESET VALUES */
#define LNTL_AFC_ID_VALUE                    0x41460100u
#define LNTL_AFC_DELAY_RESET                 8u
#define LNTL_AFC_MU_SHIFT_RESET              10u
#define LNTL_AFC_DELTA_RESET                 0x00005555u  /* 64 x PROBE_MIN^2 / 3 */
#define LNTL_AFC_PROBE_SEED_RESET            0x00000001u
#define LNTL_AFC_PROBE_RATIO_RESET           0x3000u
#define LNTL_AFC_PROBE_MIN_RESET             32u
#define LNTL_AFC_PROBE_MAX_RESET             0x2000u
#define LNTL_AFC_ENV_SHIFT_RESET             0x00000A04u
#define LNTL_AFC_PREFILL_RESET               32u
#define LNTL_AFC_POW_SHIFT_RESET             7u
#define LNTL_AFC_DIV_SHIFT_RESET             2u
#define LNTL_AFC_DIV_FLOOR_RESET             0x00004000u
#define LNTL_AFC_DIV_HOLD_RESET              64u
#define LNTL_AFC_SNAP_INTERVAL_RESET         1600u

/* ID */
#define LNTL_AFC_ID_MINOR_SHIFT              0u
#define LNTL_AFC_ID_MINOR_MASK               0x000000FFu
#define LNTL_AFC_ID_MAJOR_SHIFT              8u
#define LNTL_AFC_ID_MAJOR_MASK               0x0000FF00u
#define LNTL_AFC_ID_BLOCK_SHIFT              16u
#define LNTL_AFC_ID_BLOCK_MASK               0xFFFF0000u  /* 0x4146 */

/* CTRL */
#define LNTL_AFC_CTRL_EN_SHIFT               0u
#define LNTL_AFC_CTRL_EN_MASK                0x00000001u  /* 0 passes y and g through */
#define LNTL_AFC_CTRL_PROBE_SHIFT            1u
#define LNTL_AFC_CTRL_PROBE_MASK             0x00000002u
#define LNTL_AFC_CTRL_ADAPT_SHIFT            2u
#define LNTL_AFC_CTRL_ADAPT_MASK             0x00000004u
#define LNTL_AFC_CTRL_RESTORE0_SHIFT         4u
#define LNTL_AFC_CTRL_RESTORE0_MASK          0x00000010u  /* reads 1 until a tick takes the request */
#define LNTL_AFC_CTRL_RESTORE1_SHIFT         5u
#define LNTL_AFC_CTRL_RESTORE1_MASK          0x00000020u

/* STATUS */
#define LNTL_AFC_STATUS_PREFILL_SHIFT        0u
#define LNTL_AFC_STATUS_PREFILL_MASK         0x00000001u  /* forward path waits for its prefill */
#define LNTL_AFC_STATUS_BUSY_SHIFT           1u
#define LNTL_AFC_STATUS_BUSY_MASK            0x00000002u  /* a pass runs */
#define LNTL_AFC_STATUS_FWD_LEVEL_SHIFT      8u
#define LNTL_AFC_STATUS_FWD_LEVEL_MASK       0x00007F00u  /* forward FIFO fill */

/* SETTINGS */
#define LNTL_AFC_DELAY_TICKS_SHIFT           0u
#define LNTL_AFC_DELAY_TICKS_MASK            0x0000007Fu
#define LNTL_AFC_DELAY_MIN                   1u
#define LNTL_AFC_DELAY_MAX                   64u
#define LNTL_AFC_MU_SHIFT_SHIFT_SHIFT        0u
#define LNTL_AFC_MU_SHIFT_SHIFT_MASK         0x0000001Fu  /* mu = 2^-MU_SHIFT */
#define LNTL_AFC_DELTA_DELTA_SHIFT           0u
#define LNTL_AFC_DELTA_DELTA_MASK            0xFFFFFFFFu  /* units of 2^-30, 0 taken as 1 */
#define LNTL_AFC_PROBE_SEED_SEED_SHIFT       0u
#define LNTL_AFC_PROBE_SEED_SEED_MASK        0xFFFFFFFFu  /* 0 taken as 0x9E3779B9 */
#define LNTL_AFC_PROBE_RATIO_RATIO_SHIFT     0u
#define LNTL_AFC_PROBE_RATIO_RATIO_MASK      0x0000FFFFu  /* Q0.16 */
#define LNTL_AFC_PROBE_MIN_LEVEL_SHIFT       0u
#define LNTL_AFC_PROBE_MIN_LEVEL_MASK        0x00007FFFu  /* Q0.15 */
#define LNTL_AFC_PROBE_MAX_LEVEL_SHIFT       0u
#define LNTL_AFC_PROBE_MAX_LEVEL_MASK        0x00007FFFu  /* Q0.15, wins over PROBE_MIN */
#define LNTL_AFC_ENV_SHIFT_ATTACK_SHIFT      0u
#define LNTL_AFC_ENV_SHIFT_ATTACK_MASK       0x0000001Fu
#define LNTL_AFC_ENV_SHIFT_RELEASE_SHIFT     8u
#define LNTL_AFC_ENV_SHIFT_RELEASE_MASK      0x00001F00u
#define LNTL_AFC_PREFILL_SAMPLES_SHIFT       0u
#define LNTL_AFC_PREFILL_SAMPLES_MASK        0x0000007Fu
#define LNTL_AFC_PREFILL_MAX                 64u
#define LNTL_AFC_POW_SHIFT_SHIFT_SHIFT       0u
#define LNTL_AFC_POW_SHIFT_SHIFT_MASK        0x0000001Fu
#define LNTL_AFC_DIV_SHIFT_SHIFT_SHIFT       0u
#define LNTL_AFC_DIV_SHIFT_SHIFT_MASK        0x00000007u  /* ratio 2^DIV_SHIFT */
#define LNTL_AFC_DIV_FLOOR_POWER_SHIFT       0u
#define LNTL_AFC_DIV_FLOOR_POWER_MASK        0x7FFFFFFFu  /* units of 2^-30 */
#define LNTL_AFC_DIV_HOLD_TICKS_SHIFT        0u
#define LNTL_AFC_DIV_HOLD_TICKS_MASK         0x0000FFFFu  /* 0 taken as 1 */
#define LNTL_AFC_SNAP_INTERVAL_TICKS_SHIFT   0u
#define LNTL_AFC_SNAP_INTERVAL_TICKS_MASK    0x0000FFFFu  /* 0 takes no snapshots */

/* IRQ_STATUS and IRQ_ENABLE */
#define LNTL_AFC_IRQ_UNDERRUN_SHIFT          0u
#define LNTL_AFC_IRQ_UNDERRUN_MASK           0x00000001u  /* forward FIFO empty at a tick while running */
#define LNTL_AFC_IRQ_DIVERGE0_SHIFT          1u
#define LNTL_AFC_IRQ_DIVERGE0_MASK           0x00000002u  /* channel 0 restored from its snapshot */
#define LNTL_AFC_IRQ_DIVERGE1_SHIFT          2u
#define LNTL_AFC_IRQ_DIVERGE1_MASK           0x00000004u  /* channel 1 restored from its snapshot */

/* COEF_ADDR */
#define LNTL_AFC_COEF_ADDR_TAP_SHIFT         0u
#define LNTL_AFC_COEF_ADDR_TAP_MASK          0x0000003Fu
#define LNTL_AFC_COEF_ADDR_CHANNEL_SHIFT     6u
#define LNTL_AFC_COEF_ADDR_CHANNEL_MASK      0x00000040u
#define LNTL_AFC_COEF_ADDR_BANK_SHIFT        7u
#define LNTL_AFC_COEF_ADDR_BANK_MASK         0x00000080u  /* 0 live, 1 snapshot */

/* COEF_DATA, PY and PE */
#define LNTL_AFC_COEF_DATA_COEF_SHIFT        0u
#define LNTL_AFC_COEF_DATA_COEF_MASK         0xFFFFFFFFu  /* Q2.30 */
#define LNTL_AFC_POWER_SHIFT                 0u
#define LNTL_AFC_POWER_MASK                  0x7FFFFFFFu  /* PY0 to PE1, units of 2^-30 */

#endif
