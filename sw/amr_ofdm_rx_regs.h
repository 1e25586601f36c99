/* ========================================================================== */
/* amr_ofdm_rx_regs.h : register offsets, fields and reset values            */
/* ========================================================================== */

#ifndef AMR_OFDM_RX_REGS_H
#define AMR_OFDM_RX_REGS_H

/* -------------------------------------------------------------------------- */
/* Identity                                                                  */
/* -------------------------------------------------------------------------- */

#define AMR_RX_ID_VALUE                              0x414D524Fu
#define AMR_RX_REG_SPAN                              0x1000u

/* -------------------------------------------------------------------------- */
/* Registers                                                                 */
/* -------------------------------------------------------------------------- */

/* ID */
#define AMR_RX_ID_OFFSET                             0x000u
#define AMR_RX_ID_RESET                              0x414D524Fu
#define AMR_RX_ID_VALUE_SHIFT                        0u
#define AMR_RX_ID_VALUE_MASK                         0xFFFFFFFFu

/* VERSION */
#define AMR_RX_VERSION_OFFSET                        0x004u
#define AMR_RX_VERSION_RESET                         0x00010000u
#define AMR_RX_VERSION_MINOR_SHIFT                   0u
#define AMR_RX_VERSION_MINOR_MASK                    0x0000FFFFu
#define AMR_RX_VERSION_MAJOR_SHIFT                   16u
#define AMR_RX_VERSION_MAJOR_MASK                    0xFFFF0000u

/* CTRL */
#define AMR_RX_CTRL_OFFSET                           0x008u
#define AMR_RX_CTRL_RESET                            0x00000000u
#define AMR_RX_CTRL_ENABLE_SHIFT                     0u
#define AMR_RX_CTRL_ENABLE_MASK                      0x00000001u
#define AMR_RX_CTRL_SOFT_RST_SHIFT                   1u
#define AMR_RX_CTRL_SOFT_RST_MASK                    0x00000002u

/* STATUS */
#define AMR_RX_STATUS_OFFSET                         0x00Cu
#define AMR_RX_STATUS_RESET                          0x00000000u
#define AMR_RX_STATUS_STATE_SHIFT                    0u
#define AMR_RX_STATUS_STATE_MASK                     0x00000007u
#define AMR_RX_STATUS_SF_SEQ_SHIFT                   8u
#define AMR_RX_STATUS_SF_SEQ_MASK                    0x0000FF00u

/* IRQ_STATUS */
#define AMR_RX_IRQ_STATUS_OFFSET                     0x010u
#define AMR_RX_IRQ_STATUS_RESET                      0x00000000u
#define AMR_RX_IRQ_STATUS_EVENTS_SHIFT               0u
#define AMR_RX_IRQ_STATUS_EVENTS_MASK                0x000FFFFFu
#define AMR_RX_IRQ_STATUS_LOG_OVERFLOW_SHIFT         20u
#define AMR_RX_IRQ_STATUS_LOG_OVERFLOW_MASK          0x00100000u

/* IRQ_ENABLE */
#define AMR_RX_IRQ_ENABLE_OFFSET                     0x014u
#define AMR_RX_IRQ_ENABLE_RESET                      0x00000000u
#define AMR_RX_IRQ_ENABLE_EVENTS_SHIFT               0u
#define AMR_RX_IRQ_ENABLE_EVENTS_MASK                0x000FFFFFu
#define AMR_RX_IRQ_ENABLE_LOG_OVERFLOW_SHIFT         20u
#define AMR_RX_IRQ_ENABLE_LOG_OVERFLOW_MASK          0x00100000u

/* LOG_DATA */
#define AMR_RX_LOG_DATA_OFFSET                       0x018u
#define AMR_RX_LOG_DATA_RESET                        0x00000000u
#define AMR_RX_LOG_DATA_SF_SEQ_SHIFT                 0u
#define AMR_RX_LOG_DATA_SF_SEQ_MASK                  0x000000FFu
#define AMR_RX_LOG_DATA_TYPE_SHIFT                   16u
#define AMR_RX_LOG_DATA_TYPE_MASK                    0x001F0000u
#define AMR_RX_LOG_DATA_VALID_SHIFT                  31u
#define AMR_RX_LOG_DATA_VALID_MASK                   0x80000000u

/* LOG_STATUS */
#define AMR_RX_LOG_STATUS_OFFSET                     0x01Cu
#define AMR_RX_LOG_STATUS_RESET                      0x00000000u
#define AMR_RX_LOG_STATUS_LEVEL_SHIFT                0u
#define AMR_RX_LOG_STATUS_LEVEL_MASK                 0x0000001Fu
#define AMR_RX_LOG_STATUS_OVERFLOW_SHIFT             8u
#define AMR_RX_LOG_STATUS_OVERFLOW_MASK              0x00000100u

/* COND_GAIN */
#define AMR_RX_COND_GAIN_OFFSET                      0x040u
#define AMR_RX_COND_GAIN_RESET                       0x010C0100u
#define AMR_RX_COND_GAIN_GAIN_SHIFT                  0u
#define AMR_RX_COND_GAIN_GAIN_MASK                   0x00000FFFu
#define AMR_RX_COND_GAIN_DC_SHIFT_SHIFT              16u
#define AMR_RX_COND_GAIN_DC_SHIFT_MASK               0x000F0000u
#define AMR_RX_COND_GAIN_DC_ENABLE_SHIFT             24u
#define AMR_RX_COND_GAIN_DC_ENABLE_MASK              0x01000000u
#define AMR_RX_COND_GAIN_GAIN_STEP_ENABLE_SHIFT      25u
#define AMR_RX_COND_GAIN_GAIN_STEP_ENABLE_MASK       0x02000000u

/* COND_LEVEL */
#define AMR_RX_COND_LEVEL_OFFSET                     0x044u
#define AMR_RX_COND_LEVEL_RESET                      0x02040040u
#define AMR_RX_COND_LEVEL_GAIN_LOW_SHIFT             0u
#define AMR_RX_COND_LEVEL_GAIN_LOW_MASK              0x00000FFFu
#define AMR_RX_COND_LEVEL_GAIN_HIGH_SHIFT            16u
#define AMR_RX_COND_LEVEL_GAIN_HIGH_MASK             0x0FFF0000u

/* COND_SETTLE */
#define AMR_RX_COND_SETTLE_OFFSET                    0x048u
#define AMR_RX_COND_SETTLE_RESET                     0x00000400u
#define AMR_RX_COND_SETTLE_GAIN_SETTLE_SHIFT         0u
#define AMR_RX_COND_SETTLE_GAIN_SETTLE_MASK          0x0000FFFFu

/* DET */
#define AMR_RX_DET_OFFSET                            0x050u
#define AMR_RX_DET_RESET                             0x00302666u
#define AMR_RX_DET_THRESHOLD_SHIFT                   0u
#define AMR_RX_DET_THRESHOLD_MASK                    0x0000FFFFu
#define AMR_RX_DET_PLATEAU_MIN_SHIFT                 16u
#define AMR_RX_DET_PLATEAU_MIN_MASK                  0x00FF0000u

/* EST_CTRL */
#define AMR_RX_EST_CTRL_OFFSET                       0x060u
#define AMR_RX_EST_CTRL_RESET                        0x00000401u
#define AMR_RX_EST_CTRL_WINDOW_ENABLE_SHIFT          0u
#define AMR_RX_EST_CTRL_WINDOW_ENABLE_MASK           0x00000001u
#define AMR_RX_EST_CTRL_WEAK_SHIFT_SHIFT             8u
#define AMR_RX_EST_CTRL_WEAK_SHIFT_MASK              0x0000FF00u

/* EST_BETA */
#define AMR_RX_EST_BETA_OFFSET                       0x064u
#define AMR_RX_EST_BETA_RESET                        0x8000F000u
#define AMR_RX_EST_BETA_IM_BETA_MAX_SHIFT            0u
#define AMR_RX_EST_BETA_IM_BETA_MAX_MASK             0x0000FFFFu
#define AMR_RX_EST_BETA_IMAGE_MAX_SHIFT              16u
#define AMR_RX_EST_BETA_IMAGE_MAX_MASK               0xFFFF0000u

/* EST_CHECK */
#define AMR_RX_EST_CHECK_OFFSET                      0x068u
#define AMR_RX_EST_CHECK_RESET                       0x06004000u
#define AMR_RX_EST_CHECK_SPREAD_MAX_SHIFT            0u
#define AMR_RX_EST_CHECK_SPREAD_MAX_MASK             0x0000FFFFu
#define AMR_RX_EST_CHECK_OFFSET_MAX_SHIFT            16u
#define AMR_RX_EST_CHECK_OFFSET_MAX_MASK             0xFFFF0000u

/* FRAME */
#define AMR_RX_FRAME_OFFSET                          0x080u
#define AMR_RX_FRAME_RESET                           0x103F0040u
#define AMR_RX_FRAME_N_DATA_SHIFT                    0u
#define AMR_RX_FRAME_N_DATA_MASK                     0x000007FFu
#define AMR_RX_FRAME_MOD_MASK_SHIFT                  16u
#define AMR_RX_FRAME_MOD_MASK_MASK                   0x003F0000u
#define AMR_RX_FRAME_BACKOFF_SHIFT                   24u
#define AMR_RX_FRAME_BACKOFF_MASK                    0xFF000000u

/* LIMITS */
#define AMR_RX_LIMITS_OFFSET                         0x084u
#define AMR_RX_LIMITS_RESET                          0x00001032u
#define AMR_RX_LIMITS_HOLDOVER_MAX_SHIFT             0u
#define AMR_RX_LIMITS_HOLDOVER_MAX_MASK              0x0000000Fu
#define AMR_RX_LIMITS_HDR_FAIL_MAX_SHIFT             4u
#define AMR_RX_LIMITS_HDR_FAIL_MAX_MASK              0x000000F0u
#define AMR_RX_LIMITS_EVM_LOSS_COUNT_SHIFT           8u
#define AMR_RX_LIMITS_EVM_LOSS_COUNT_MASK            0x0000FF00u

/* WATCHDOG */
#define AMR_RX_WATCHDOG_OFFSET                       0x088u
#define AMR_RX_WATCHDOG_RESET                        0x00100000u
#define AMR_RX_WATCHDOG_CYCLES_SHIFT                 0u
#define AMR_RX_WATCHDOG_CYCLES_MASK                  0x00FFFFFFu

/* EQ_EVM */
#define AMR_RX_EQ_EVM_OFFSET                         0x090u
#define AMR_RX_EQ_EVM_RESET                          0x40002000u
#define AMR_RX_EQ_EVM_EVM_ERASE_SHIFT                0u
#define AMR_RX_EQ_EVM_EVM_ERASE_MASK                 0x0000FFFFu
#define AMR_RX_EQ_EVM_EVM_LOSS_SHIFT                 16u
#define AMR_RX_EQ_EVM_EVM_LOSS_MASK                  0xFFFF0000u

/* EQ_LOOP */
#define AMR_RX_EQ_LOOP_OFFSET                        0x094u
#define AMR_RX_EQ_LOOP_RESET                         0x01140F28u
#define AMR_RX_EQ_LOOP_MIN_PILOTS_SHIFT              0u
#define AMR_RX_EQ_LOOP_MIN_PILOTS_MASK               0x0000003Fu
#define AMR_RX_EQ_LOOP_LOOP_KP_SHIFT                 8u
#define AMR_RX_EQ_LOOP_LOOP_KP_MASK                  0x00001F00u
#define AMR_RX_EQ_LOOP_LOOP_KI_SHIFT                 16u
#define AMR_RX_EQ_LOOP_LOOP_KI_MASK                  0x001F0000u
#define AMR_RX_EQ_LOOP_SMOOTH_ENABLE_SHIFT           24u
#define AMR_RX_EQ_LOOP_SMOOTH_ENABLE_MASK            0x01000000u

/* EQ_TIMING */
#define AMR_RX_EQ_TIMING_OFFSET                      0x098u
#define AMR_RX_EQ_TIMING_RESET                       0x00000411u
#define AMR_RX_EQ_TIMING_TIMING_ENABLE_SHIFT         0u
#define AMR_RX_EQ_TIMING_TIMING_ENABLE_MASK          0x00000001u
#define AMR_RX_EQ_TIMING_TIMING_KT_SHIFT             4u
#define AMR_RX_EQ_TIMING_TIMING_KT_MASK              0x000000F0u
#define AMR_RX_EQ_TIMING_TIMING_KR_SHIFT             8u
#define AMR_RX_EQ_TIMING_TIMING_KR_MASK              0x00000F00u

/* DMP */
#define AMR_RX_DMP_OFFSET                            0x0A0u
#define AMR_RX_DMP_RESET                             0x00000410u
#define AMR_RX_DMP_LLR_SCALE_SHIFT                   0u
#define AMR_RX_DMP_LLR_SCALE_MASK                    0x000000FFu
#define AMR_RX_DMP_DC_GUARD_SHIFT                    8u
#define AMR_RX_DMP_DC_GUARD_MASK                     0x00000F00u

/* EST_EPS */
#define AMR_RX_EST_EPS_OFFSET                        0x0C0u
#define AMR_RX_EST_EPS_RESET                         0x00000000u
#define AMR_RX_EST_EPS_EPS_HAT_SHIFT                 0u
#define AMR_RX_EST_EPS_EPS_HAT_MASK                  0x0000FFFFu
#define AMR_RX_EST_EPS_EPS_FRAC_SHIFT                16u
#define AMR_RX_EST_EPS_EPS_FRAC_MASK                 0xFFFF0000u

/* EST_BETA_RE */
#define AMR_RX_EST_BETA_RE_OFFSET                    0x0C4u
#define AMR_RX_EST_BETA_RE_RESET                     0x00000000u
#define AMR_RX_EST_BETA_RE_VALUE_SHIFT               0u
#define AMR_RX_EST_BETA_RE_VALUE_MASK                0xFFFFFFFFu

/* EST_BETA_IM */
#define AMR_RX_EST_BETA_IM_OFFSET                    0x0C8u
#define AMR_RX_EST_BETA_IM_RESET                     0x00000000u
#define AMR_RX_EST_BETA_IM_VALUE_SHIFT               0u
#define AMR_RX_EST_BETA_IM_VALUE_MASK                0xFFFFFFFFu

/* EST_REJECT */
#define AMR_RX_EST_REJECT_OFFSET                     0x0CCu
#define AMR_RX_EST_REJECT_RESET                      0x00000000u
#define AMR_RX_EST_REJECT_WEAK_TONES_SHIFT           0u
#define AMR_RX_EST_REJECT_WEAK_TONES_MASK            0x00000001u
#define AMR_RX_EST_REJECT_FLAGGED_SHIFT              1u
#define AMR_RX_EST_REJECT_FLAGGED_MASK               0x00000002u
#define AMR_RX_EST_REJECT_OFFSET_SHIFT               2u
#define AMR_RX_EST_REJECT_OFFSET_MASK                0x00000004u
#define AMR_RX_EST_REJECT_SPREAD_SHIFT               3u
#define AMR_RX_EST_REJECT_SPREAD_MASK                0x00000008u
#define AMR_RX_EST_REJECT_IMAGE_SHIFT                4u
#define AMR_RX_EST_REJECT_IMAGE_MASK                 0x00000010u
#define AMR_RX_EST_REJECT_IM_BETA_SHIFT              5u
#define AMR_RX_EST_REJECT_IM_BETA_MASK               0x00000020u
#define AMR_RX_EST_REJECT_BRANCH_SHIFT               6u
#define AMR_RX_EST_REJECT_BRANCH_MASK                0x00000040u

/* EST_C11 */
#define AMR_RX_EST_C11_OFFSET                        0x0D0u
#define AMR_RX_EST_C11_RESET                         0x00000000u
#define AMR_RX_EST_C11_VALUE_SHIFT                   0u
#define AMR_RX_EST_C11_VALUE_MASK                    0xFFFFFFFFu

/* EST_C12 */
#define AMR_RX_EST_C12_OFFSET                        0x0D4u
#define AMR_RX_EST_C12_RESET                         0x00000000u
#define AMR_RX_EST_C12_VALUE_SHIFT                   0u
#define AMR_RX_EST_C12_VALUE_MASK                    0xFFFFFFFFu

/* EST_C21 */
#define AMR_RX_EST_C21_OFFSET                        0x0D8u
#define AMR_RX_EST_C21_RESET                         0x00000000u
#define AMR_RX_EST_C21_VALUE_SHIFT                   0u
#define AMR_RX_EST_C21_VALUE_MASK                    0xFFFFFFFFu

/* EST_C22 */
#define AMR_RX_EST_C22_OFFSET                        0x0DCu
#define AMR_RX_EST_C22_RESET                         0x00000000u
#define AMR_RX_EST_C22_VALUE_SHIFT                   0u
#define AMR_RX_EST_C22_VALUE_MASK                    0xFFFFFFFFu

/* EST_NCO_STEP */
#define AMR_RX_EST_NCO_STEP_OFFSET                   0x0E0u
#define AMR_RX_EST_NCO_STEP_RESET                    0x00000000u
#define AMR_RX_EST_NCO_STEP_VALUE_SHIFT              0u
#define AMR_RX_EST_NCO_STEP_VALUE_MASK               0xFFFFFFFFu

/* EVM */
#define AMR_RX_EVM_OFFSET                            0x0E4u
#define AMR_RX_EVM_RESET                             0x00000000u
#define AMR_RX_EVM_VALUE_SHIFT                       0u
#define AMR_RX_EVM_VALUE_MASK                        0x0000FFFFu

/* LOOP_DELTA */
#define AMR_RX_LOOP_DELTA_OFFSET                     0x0E8u
#define AMR_RX_LOOP_DELTA_RESET                      0x00000000u
#define AMR_RX_LOOP_DELTA_VALUE_SHIFT                0u
#define AMR_RX_LOOP_DELTA_VALUE_MASK                 0xFFFFFFFFu

/* -------------------------------------------------------------------------- */
/* Events: counter index, interrupt bit and log type                         */
/* -------------------------------------------------------------------------- */

#define AMR_RX_EVENT_SAT                             0u
#define AMR_RX_EVENT_GAIN_STEP                       1u
#define AMR_RX_EVENT_SYNC_FOUND                      2u
#define AMR_RX_EVENT_EST_DONE                        3u
#define AMR_RX_EVENT_EST_REJECTED                    4u
#define AMR_RX_EVENT_DLY_CORRECTED                   5u
#define AMR_RX_EVENT_DLY_UNCORRECTABLE               6u
#define AMR_RX_EVENT_FFT_OVERFLOW                    7u
#define AMR_RX_EVENT_CH_CORRECTED                    8u
#define AMR_RX_EVENT_CH_UNCORRECTABLE                9u
#define AMR_RX_EVENT_CH_REFRESH_SKIPPED              10u
#define AMR_RX_EVENT_SYM_ERASED                      11u
#define AMR_RX_EVENT_HDR_OK                          12u
#define AMR_RX_EVENT_HDR_FAIL                        13u
#define AMR_RX_EVENT_SLIP                            14u
#define AMR_RX_EVENT_SYM_DELIVERED                   15u
#define AMR_RX_EVENT_SYM_DROPPED                     16u
#define AMR_RX_EVENT_LOCK_LOST                       17u
#define AMR_RX_EVENT_WATCHDOG                        18u
#define AMR_RX_EVENT_WIN_DROPPED                     19u
#define AMR_RX_EVENT_COUNT                           20u
#define AMR_RX_IRQ_LOG_OVERFLOW                      20u

#define AMR_RX_COUNT_BASE_OFFSET                     0x100u
#define AMR_RX_COUNT_OFFSET(event)                   (AMR_RX_COUNT_BASE_OFFSET + 4u * (event))

/* -------------------------------------------------------------------------- */
/* Values of STATUS.STATE                                                    */
/* -------------------------------------------------------------------------- */

#define AMR_RX_STATE_SEARCH                          0u
#define AMR_RX_STATE_ACQUIRE                         1u
#define AMR_RX_STATE_TRACK                           2u
#define AMR_RX_STATE_HOLDOVER                        3u
#define AMR_RX_STATE_LOST                            4u

#endif
