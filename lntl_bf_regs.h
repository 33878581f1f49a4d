#ifndef LNTL_BF_REGS_H
#define LNTL_BF_REGS_H

/* REGISTER OFFSETS (bytes) */
#define LNTL_BF_ID                           0x000u       /* RO */
#define LNTL_BF_CTRL                         0x004u       /* RW, SIDE fixed while LINK_EN is set */
#define LNTL_BF_STATUS                       0x008u       /* RO */
#define LNTL_BF_IRQ_STATUS                   0x00Cu       /* W1C, an event in the cycle of the write wins */
#define LNTL_BF_IRQ_ENABLE                   0x010u       /* RW */
#define LNTL_BF_DELAY                        0x014u       /* RW, 64 to 255 and only while LINK_EN is clear, else PSLVERR */
#define LNTL_BF_TICK_RECIP                   0x018u       /* RW */
#define LNTL_BF_TICK_COUNT                   0x01Cu       /* RW, writes only while LINK_EN is clear, else PSLVERR */
#define LNTL_BF_LEAD                         0x020u       /* RW */
#define LNTL_BF_LOOP_GAINS                   0x024u       /* RW */
#define LNTL_BF_ACQ_COUNT                    0x028u       /* RW */
#define LNTL_BF_LINK_TIMEOUT                 0x02Cu       /* RW */
#define LNTL_BF_TOLERANCE                    0x030u       /* RW */
#define LNTL_BF_SETTINGS                     0x034u       /* RW, MODE 3 gives PSLVERR */
#define LNTL_BF_PROPOSE                      0x038u       /* WO, waits during a pass, PSLVERR while a pending or a PROPOSE is held */
#define LNTL_BF_ACTIVE                       0x03Cu       /* RO */
#define LNTL_BF_EPOCHS                       0x040u       /* RO */
#define LNTL_BF_PENDING                      0x044u       /* RO */
#define LNTL_BF_PENDING_FRAME                0x048u       /* RO */
#define LNTL_BF_PEER                         0x04Cu       /* RO */
#define LNTL_BF_THETA_INT                    0x050u       /* RO, a read copies the fraction into THETA_FRAC */
#define LNTL_BF_THETA_FRAC                   0x054u       /* RO */
#define LNTL_BF_EPSILON                      0x058u       /* RO */
#define LNTL_BF_LATENCY                      0x05Cu       /* RO */
#define LNTL_BF_COEF_ADDR                    0x060u       /* RW */
#define LNTL_BF_COEF_DATA                    0x064u       /* RW, waits during a pass, moves COEF_ADDR on by one */
#define LNTL_BF_DELTA                        0x068u       /* RW */
#define LNTL_BF_TICKS                        0x080u       /* RO, counters saturate and clear on reset only */
#define LNTL_BF_TX_PACKETS                   0x084u
#define LNTL_BF_TX_REPLACED                  0x088u
#define LNTL_BF_RX_PACKETS                   0x08Cu
#define LNTL_BF_RX_BAD_CRC                   0x090u
#define LNTL_BF_RX_BAD_LENGTH                0x094u
#define LNTL_BF_RX_BAD_VERSION               0x098u
#define LNTL_BF_RX_DUPLICATE                 0x09Cu
#define LNTL_BF_RX_LATE                      0x0A0u
#define LNTL_BF_RX_REORDERED                 0x0A4u
#define LNTL_BF_RX_LOST_FRAMES               0x0A8u
#define LNTL_BF_RX_REFILLED                  0x0ACu
#define LNTL_BF_RESTARTS                     0x0B0u
#define LNTL_BF_LINK_LOSSES                  0x0B4u
#define LNTL_BF_OUTLIERS                     0x0B8u
#define LNTL_BF_CONCEALED                    0x0BCu
#define LNTL_BF_EPOCH_CONFLICTS              0x0C0u
#define LNTL_BF_LATE_APPLIES                 0x0C4u
#define LNTL_BF_SAT_UPDATE                   0x0C8u
#define LNTL_BF_SAT_OUTPUT                   0x0CCu

/* COUNTERS */
#define LNTL_BF_COUNTER_BASE                 0x080u
#define LNTL_BF_COUNTERS                     20u
#define LNTL_BF_COUNTER(index)               (LNTL_BF_COUNTER_BASE + 4u * (index))

/* RESET VALUES */
#define LNTL_BF_ID_VALUE                     0x42460001u
#define LNTL_BF_CTRL_RESET                   0x00000000u
#define LNTL_BF_STATUS_RESET                 0x00000020u  /* fresh, link off */
#define LNTL_BF_IRQ_ENABLE_RESET             0x00000000u
#define LNTL_BF_DELAY_RESET                  128u
#define LNTL_BF_TICK_RECIP_RESET             504u         /* 16 kHz at 533 MHz */
#define LNTL_BF_TICK_COUNT_RESET             0u
#define LNTL_BF_LEAD_RESET                   8u
#define LNTL_BF_LOOP_GAINS_RESET             0x10050B03u  /* KP_ACQ 3, KI_ACQ 11, KP 5, KI 16 */
#define LNTL_BF_ACQ_COUNT_RESET              160u         /* gear bounds 20, 40, 80 */
#define LNTL_BF_LINK_TIMEOUT_RESET           32u
#define LNTL_BF_TOLERANCE_RESET              0x04000180u  /* LOCK_TOL 1.5 ticks, UNLOCK_TOL 4 ticks */
#define LNTL_BF_SETTINGS_RESET               0x00000040u  /* local, no adaptation, MU_SHIFT 4, no leak, ETA 0 */
#define LNTL_BF_ACTIVE_RESET                 0x00000040u
#define LNTL_BF_DELTA_RESET                  0x00010000u

/* ID */
#define LNTL_BF_ID_MINOR_SHIFT               0u
#define LNTL_BF_ID_MINOR_MASK                0x000000FFu
#define LNTL_BF_ID_MAJOR_SHIFT               8u
#define LNTL_BF_ID_MAJOR_MASK                0x0000FF00u
#define LNTL_BF_ID_BLOCK_SHIFT               16u
#define LNTL_BF_ID_BLOCK_MASK                0xFFFF0000u  /* 0x4246 */

/* CTRL */
#define LNTL_BF_CTRL_LINK_EN_SHIFT           0u
#define LNTL_BF_CTRL_LINK_EN_MASK            0x00000001u
#define LNTL_BF_CTRL_SIDE_SHIFT              1u
#define LNTL_BF_CTRL_SIDE_MASK               0x00000002u  /* 1 left, 0 right */
#define LNTL_BF_CTRL_REDUNDANT_SHIFT         2u
#define LNTL_BF_CTRL_REDUNDANT_MASK          0x00000004u  /* packets carry the frame before */

/* STATUS */
#define LNTL_BF_STATUS_LINK_STATE_SHIFT      0u
#define LNTL_BF_STATUS_LINK_STATE_MASK       0x00000003u  /* LINK_* below */
#define LNTL_BF_STATUS_EFFECTIVE_MODE_SHIFT  2u
#define LNTL_BF_STATUS_EFFECTIVE_MODE_MASK   0x0000000Cu  /* MODE_* below */
#define LNTL_BF_STATUS_FADING_SHIFT          4u
#define LNTL_BF_STATUS_FADING_MASK           0x00000010u
#define LNTL_BF_STATUS_FRESH_SHIFT           5u
#define LNTL_BF_STATUS_FRESH_MASK            0x00000020u
#define LNTL_BF_STATUS_PENDING_SHIFT         6u
#define LNTL_BF_STATUS_PENDING_MASK          0x00000040u
#define LNTL_BF_STATUS_PENDING_OWN_SHIFT     7u
#define LNTL_BF_STATUS_PENDING_OWN_MASK      0x00000080u
#define LNTL_BF_STATUS_PROPOSE_HELD_SHIFT    8u
#define LNTL_BF_STATUS_PROPOSE_HELD_MASK     0x00000100u
#define LNTL_BF_STATUS_BUSY_SHIFT            9u
#define LNTL_BF_STATUS_BUSY_MASK             0x00000200u  /* a pass runs */
#define LNTL_BF_STATUS_SNAPPED_SHIFT         10u
#define LNTL_BF_STATUS_SNAPPED_MASK          0x00000400u  /* theta holds a measurement */
#define LNTL_BF_LINK_OFF                     0u
#define LNTL_BF_LINK_ACQUIRE                 1u
#define LNTL_BF_LINK_LOCKED                  2u
#define LNTL_BF_LINK_LOST                    3u

/* IRQ_STATUS and IRQ_ENABLE */
#define LNTL_BF_IRQ_LINK_LOST_SHIFT          0u
#define LNTL_BF_IRQ_LINK_LOST_MASK           0x00000001u
#define LNTL_BF_IRQ_PEER_RESTART_SHIFT       1u
#define LNTL_BF_IRQ_PEER_RESTART_MASK        0x00000002u
#define LNTL_BF_IRQ_D_MISMATCH_SHIFT         2u
#define LNTL_BF_IRQ_D_MISMATCH_MASK          0x00000004u
#define LNTL_BF_IRQ_PROPOSAL_LOST_SHIFT      3u
#define LNTL_BF_IRQ_PROPOSAL_LOST_MASK       0x00000008u
#define LNTL_BF_IRQ_APPLIED_SHIFT            4u
#define LNTL_BF_IRQ_APPLIED_MASK             0x00000010u

/* SETTINGS, PENDING and ACTIVE (the settings word) */
#define LNTL_BF_SET_MODE_SHIFT               0u
#define LNTL_BF_SET_MODE_MASK                0x00000003u
#define LNTL_BF_SET_ADAPT_SHIFT              2u
#define LNTL_BF_SET_ADAPT_MASK               0x00000004u
#define LNTL_BF_SET_MU_SHIFT_SHIFT           4u
#define LNTL_BF_SET_MU_SHIFT_MASK            0x000000F0u  /* mu = 2^-MU_SHIFT */
#define LNTL_BF_SET_LEAK_SHIFT_SHIFT         8u
#define LNTL_BF_SET_LEAK_SHIFT_MASK          0x00001F00u  /* 0 for no leak */
#define LNTL_BF_SET_ETA_SHIFT                16u
#define LNTL_BF_SET_ETA_MASK                 0x00FF0000u  /* Q0.8 */
#define LNTL_BF_MODE_LOCAL                   0u
#define LNTL_BF_MODE_BINAURAL                1u
#define LNTL_BF_MODE_BYPASS                  2u

/* SETTINGS */
#define LNTL_BF_DELAY_TICKS_SHIFT            0u
#define LNTL_BF_DELAY_TICKS_MASK             0x000000FFu
#define LNTL_BF_DELAY_MIN                    64u
#define LNTL_BF_DELAY_MAX                    255u
#define LNTL_BF_TICK_RECIP_RECIP_SHIFT       0u
#define LNTL_BF_TICK_RECIP_RECIP_MASK        0x0000FFFFu  /* round(2^24 / cycles a tick) */
#define LNTL_BF_TICK_COUNT_INDEX_SHIFT       0u
#define LNTL_BF_TICK_COUNT_INDEX_MASK        0x00FFFFFFu  /* index of the next tick */
#define LNTL_BF_LEAD_FRAMES_SHIFT            0u
#define LNTL_BF_LEAD_FRAMES_MASK             0x000000FFu
#define LNTL_BF_LOOP_GAINS_KP_ACQ_SHIFT      0u
#define LNTL_BF_LOOP_GAINS_KP_ACQ_MASK       0x0000001Fu
#define LNTL_BF_LOOP_GAINS_KI_ACQ_SHIFT      8u
#define LNTL_BF_LOOP_GAINS_KI_ACQ_MASK       0x00001F00u
#define LNTL_BF_LOOP_GAINS_KP_SHIFT          16u
#define LNTL_BF_LOOP_GAINS_KP_MASK           0x001F0000u
#define LNTL_BF_LOOP_GAINS_KI_SHIFT          24u
#define LNTL_BF_LOOP_GAINS_KI_MASK           0x1F000000u
#define LNTL_BF_ACQ_COUNT_COUNT_SHIFT        0u
#define LNTL_BF_ACQ_COUNT_COUNT_MASK         0x000000FFu
#define LNTL_BF_LINK_TIMEOUT_FRAMES_SHIFT    0u
#define LNTL_BF_LINK_TIMEOUT_FRAMES_MASK     0x000000FFu  /* 0 taken as 1 */
#define LNTL_BF_TOLERANCE_LOCK_SHIFT         0u
#define LNTL_BF_TOLERANCE_LOCK_MASK          0x0000FFFFu  /* units of 2^-8 tick */
#define LNTL_BF_TOLERANCE_UNLOCK_SHIFT       16u
#define LNTL_BF_TOLERANCE_UNLOCK_MASK        0xFFFF0000u  /* units of 2^-8 tick */
#define LNTL_BF_DELTA_DELTA_SHIFT            0u
#define LNTL_BF_DELTA_DELTA_MASK             0xFFFFFFFFu  /* units of 2^-30, 0 taken as 1 */

/* AGREEMENT STATE */
#define LNTL_BF_EPOCHS_ACTIVE_SHIFT          0u
#define LNTL_BF_EPOCHS_ACTIVE_MASK           0x0000FFFFu
#define LNTL_BF_EPOCHS_PENDING_SHIFT         16u
#define LNTL_BF_EPOCHS_PENDING_MASK          0xFFFF0000u  /* 0 without a pending */
#define LNTL_BF_EPOCH_SIDE_MASK              0x00000001u  /* owner, 1 left */
#define LNTL_BF_EPOCH_COUNT_SHIFT            1u
#define LNTL_BF_EPOCH_COUNT_MASK             0x0000FFFEu
#define LNTL_BF_PENDING_FRAME_FRAME_SHIFT    0u
#define LNTL_BF_PENDING_FRAME_FRAME_MASK     0x0000FFFFu  /* in the owner's frames */
#define LNTL_BF_PEER_ACTIVE_SHIFT            0u
#define LNTL_BF_PEER_ACTIVE_MASK             0x0000FFFFu
#define LNTL_BF_PEER_PENDING_SHIFT           16u
#define LNTL_BF_PEER_PENDING_MASK            0xFFFF0000u

/* LOOP */
#define LNTL_BF_THETA_INT_TICKS_SHIFT        0u
#define LNTL_BF_THETA_INT_TICKS_MASK         0x00FFFFFFu
#define LNTL_BF_THETA_FRAC_FRAC_SHIFT        0u
#define LNTL_BF_THETA_FRAC_FRAC_MASK         0x00FFFFFFu  /* units of 2^-24 tick */
#define LNTL_BF_EPSILON_EPSILON_MASK         0xFFFFFFFFu  /* 2^-32 tick per tick, sign-extended from 24 bits */
#define LNTL_BF_LATENCY_LATENCY_MASK         0xFFFFFFFFu  /* 2^-8 tick, signed */

/* COEF_ADDR and COEF_DATA */
#define LNTL_BF_COEF_ADDR_ADDR_SHIFT         0u
#define LNTL_BF_COEF_ADDR_ADDR_MASK          0x000000FFu
#define LNTL_BF_COEF_BEAM_FRONT              0x00u        /* h_f[k] at 0x00 + k, Q2.14 in bits 15:0 */
#define LNTL_BF_COEF_BEAM_REAR               0x10u        /* h_r[k] at 0x10 + k */
#define LNTL_BF_COEF_ADAPTIVE                0x40u        /* w[k] at 0x40 + k, Q2.30 */
#define LNTL_BF_COEF_BEAM_TAPS               16u
#define LNTL_BF_COEF_ADAPTIVE_TAPS           64u

#endif
