/* Eyebright-PPR register map as software sees it on the AXI4-Lite port */
#ifndef EB_REGS_H
#define EB_REGS_H

/*
 * Addresses are byte offsets from the base of the block. Field masks are
 * given in place, so a field reads as (value & MASK) >> SHIFT. Defaults are
 * field values after reset.
 */

/* Global registers */
#define EB_ID                               0x0000u
#define EB_COMMIT                           0x0004u
#define EB_STATUS                           0x0008u
#define EB_STICKY                           0x000Cu
#define EB_IRQ_ENABLE                       0x0010u
#define EB_COMMAND                          0x0014u
#define EB_ORBIT_COUNT                      0x0018u
#define EB_EVENT_NUMBER                     0x001Cu
#define EB_OVERFLOW_COUNT                   0x0020u
#define EB_DATA_LOST_COUNT                  0x0024u
#define EB_EVENT_COUNT                      0x0028u
#define EB_LOST_COUNT                       0x002Cu
#define EB_ORBIT_LENGTH                     0x0040u
#define EB_VETO                             0x0044u
#define EB_SAT_CODE                         0x0048u
#define EB_DECISION_TABLE                   0x004Cu
#define EB_READOUT_CONFIG                   0x0050u
#define EB_BUSY_CONFIG                      0x0054u
#define EB_TP_CONFIG                        0x0058u
#define EB_TP_REPEAT                        0x005Cu
#define EB_RATE_CONFIG                      0x0060u
#define EB_SPY_CONFIG                       0x0064u
#define EB_PLAYBACK_CONFIG                  0x0068u
#define EB_LEARN_CONFIG                     0x0070u
#define EB_LEARN_STATUS                     0x0074u
#define EB_INSTALL_COUNT                    0x0078u
#define EB_DISCARD_COUNT                    0x007Cu
#define EB_TABLE_ADDR                       0x0080u
#define EB_TABLE_DATA                       0x0084u
#define EB_SET_LIMITS                       0x0088u
#define EB_INPUT_MODE                       0x008Cu
#define EB_SEED_THRESHOLD                   0x0090u
#define EB_LEARN_MASK_BASE                  0x00A0u
#define EB_LEARN_MASK_WORDS                 8u
#define EB_LEARN_MASK(word)                 (EB_LEARN_MASK_BASE + 4u * (unsigned)(word))

/* ID (RO) */
#define EB_ID_MINOR_SHIFT                   0
#define EB_ID_MINOR_MASK                    0x0000000Fu
#define EB_ID_MINOR_DEFAULT                 0x5u
#define EB_ID_MAJOR_SHIFT                   4
#define EB_ID_MAJOR_MASK                    0x000000F0u
#define EB_ID_MAJOR_DEFAULT                 0x1u
#define EB_ID_SLICES_SHIFT                  8
#define EB_ID_SLICES_MASK                   0x0000FF00u
#define EB_ID_MARKER_SHIFT                  16
#define EB_ID_MARKER_MASK                   0xFFFF0000u
#define EB_ID_MARKER_DEFAULT                0xEB50u

/* COMMIT: write bit 0 to request a commit; reads show the commit state */
#define EB_COMMIT_REQUEST_SHIFT             0
#define EB_COMMIT_REQUEST_MASK              0x00000001u
#define EB_COMMIT_PENDING_SHIFT             0
#define EB_COMMIT_PENDING_MASK              0x00000001u
#define EB_COMMIT_HOLDOFF_SHIFT             1
#define EB_COMMIT_HOLDOFF_MASK              0x00000002u
#define EB_COMMIT_PATTERN_BUSY_SHIFT        2
#define EB_COMMIT_PATTERN_BUSY_MASK         0x00000004u

/* STATUS (RO) */
#define EB_STATUS_SYNCHRONIZED_SHIFT        0
#define EB_STATUS_SYNCHRONIZED_MASK         0x00000001u
#define EB_STATUS_BUSY_SHIFT                1
#define EB_STATUS_BUSY_MASK                 0x00000002u
#define EB_STATUS_LANES_LOCKED_SHIFT        2
#define EB_STATUS_LANES_LOCKED_MASK         0x00000004u

/* STICKY (RW1C for bits 0 to 4 and 7, bits 5 and 6 are read-only summaries)
 * and IRQ_ENABLE (RW, one enable per STICKY bit, default 0) */
#define EB_STICKY_PHASE_ERROR_SHIFT         0
#define EB_STICKY_PHASE_ERROR_MASK          0x00000001u
#define EB_STICKY_CROSSING_ERROR_SHIFT      1
#define EB_STICKY_CROSSING_ERROR_MASK       0x00000002u
#define EB_STICKY_OVERFLOW_SHIFT            2
#define EB_STICKY_OVERFLOW_MASK             0x00000004u
#define EB_STICKY_ACCEPT_LOST_SHIFT         3
#define EB_STICKY_ACCEPT_LOST_MASK          0x00000008u
#define EB_STICKY_DATA_LOST_SHIFT           4
#define EB_STICKY_DATA_LOST_MASK            0x00000010u
#define EB_STICKY_LANE_ERROR_SHIFT          5
#define EB_STICKY_LANE_ERROR_MASK           0x00000020u
#define EB_STICKY_CHANNEL_ERROR_SHIFT       6
#define EB_STICKY_CHANNEL_ERROR_MASK        0x00000040u
#define EB_STICKY_LEARN_DISCARD_SHIFT       7
#define EB_STICKY_LEARN_DISCARD_MASK        0x00000080u
#define EB_STICKY_CLEARABLE_MASK            0x0000009Fu
#define EB_IRQ_ENABLE_MASK                  0x000000FFu
#define EB_IRQ_ENABLE_DEFAULT               0x00u

/* COMMAND (WO), every bit acts once when written as 1 */
#define EB_COMMAND_TP_SHIFT                 0
#define EB_COMMAND_TP_MASK                  0x00000001u
#define EB_COMMAND_SPY_SHIFT                1
#define EB_COMMAND_SPY_MASK                 0x00000002u
#define EB_COMMAND_SPY_ARM_SHIFT            2
#define EB_COMMAND_SPY_ARM_MASK             0x00000004u
#define EB_COMMAND_CLEAR_FLAGS_SHIFT        3
#define EB_COMMAND_CLEAR_FLAGS_MASK         0x00000008u
#define EB_COMMAND_CLEAR_COUNTERS_SHIFT     4
#define EB_COMMAND_CLEAR_COUNTERS_MASK      0x00000010u

/* ORBIT_COUNT and EVENT_NUMBER (RO) */
#define EB_ORBIT_COUNT_VALUE_SHIFT          0
#define EB_ORBIT_COUNT_VALUE_MASK           0x00FFFFFFu
#define EB_EVENT_NUMBER_NEXT_SHIFT          0
#define EB_EVENT_NUMBER_NEXT_MASK           0x00FFFFFFu
#define EB_EVENT_NUMBER_ECR_SHIFT           24
#define EB_EVENT_NUMBER_ECR_MASK            0xFF000000u

/* ORBIT_LENGTH (RW shadow), orbit length minus 1; values below 31 act as 31 */
#define EB_ORBIT_LENGTH_VALUE_SHIFT         0
#define EB_ORBIT_LENGTH_VALUE_MASK          0x00000FFFu
#define EB_ORBIT_LENGTH_VALUE_DEFAULT       3563u
#define EB_ORBIT_LENGTH_VALUE_MIN           31u

/* VETO, SAT_CODE and DECISION_TABLE (RW shadow) */
#define EB_VETO_VALUE_SHIFT                 0
#define EB_VETO_VALUE_MASK                  0x0000000Fu
#define EB_VETO_VALUE_DEFAULT               2u
#define EB_SAT_CODE_VALUE_SHIFT             0
#define EB_SAT_CODE_VALUE_MASK              0x00003FFFu
#define EB_SAT_CODE_VALUE_DEFAULT           16383u
#define EB_DECISION_TABLE_VALUE_SHIFT       0
#define EB_DECISION_TABLE_VALUE_MASK        0xFFFFFFFFu
#define EB_DECISION_TABLE_VALUE_DEFAULT     0xCCF0F0F0u

/* READOUT_CONFIG (RW shadow); a window of 0 acts as 1, pre-samples above
 * window - 1 act as window - 1, latency is clamped to 16..80 */
#define EB_READOUT_CONFIG_WINDOW_SHIFT      0
#define EB_READOUT_CONFIG_WINDOW_MASK       0x00000007u
#define EB_READOUT_CONFIG_WINDOW_DEFAULT    5u
#define EB_READOUT_CONFIG_PRE_SHIFT         4
#define EB_READOUT_CONFIG_PRE_MASK          0x00000070u
#define EB_READOUT_CONFIG_PRE_DEFAULT       2u
#define EB_READOUT_CONFIG_LATENCY_SHIFT     8
#define EB_READOUT_CONFIG_LATENCY_MASK      0x00007F00u
#define EB_READOUT_CONFIG_LATENCY_DEFAULT   40u
#define EB_READOUT_CONFIG_LATENCY_MIN       16u
#define EB_READOUT_CONFIG_LATENCY_MAX       80u
#define EB_READOUT_CONFIG_ZS_SHIFT          16
#define EB_READOUT_CONFIG_ZS_MASK           0x00010000u
#define EB_READOUT_CONFIG_ZS_DEFAULT        0u
#define EB_READOUT_CONFIG_COMPRESS_SHIFT    17
#define EB_READOUT_CONFIG_COMPRESS_MASK     0x00020000u
#define EB_READOUT_CONFIG_COMPRESS_DEFAULT  0u

/* BUSY_CONFIG (RW shadow); the level default is three quarters of the
 * derandomizer, 512 beats per slice */
#define EB_BUSY_CONFIG_LEVEL_SHIFT          0
#define EB_BUSY_CONFIG_LEVEL_MASK           0x0000FFFFu
#define EB_BUSY_CONFIG_LEVEL_DEFAULT(slices) (384u * (unsigned)(slices))
#define EB_BUSY_CONFIG_QUEUE_SHIFT          16
#define EB_BUSY_CONFIG_QUEUE_MASK           0x001F0000u
#define EB_BUSY_CONFIG_QUEUE_DEFAULT        12u

/* TP_CONFIG and TP_REPEAT (RW shadow); a count or spacing of 0 acts as 1 */
#define EB_TP_CONFIG_CROSSING_SHIFT         0
#define EB_TP_CONFIG_CROSSING_MASK          0x00000FFFu
#define EB_TP_CONFIG_CROSSING_DEFAULT       0u
#define EB_TP_CONFIG_DELAY_SHIFT            16
#define EB_TP_CONFIG_DELAY_MASK             0x00FF0000u
#define EB_TP_CONFIG_DELAY_DEFAULT          0u
#define EB_TP_REPEAT_COUNT_SHIFT            0
#define EB_TP_REPEAT_COUNT_MASK             0x0000FFFFu
#define EB_TP_REPEAT_COUNT_DEFAULT          0u
#define EB_TP_REPEAT_SPACING_SHIFT          16
#define EB_TP_REPEAT_SPACING_MASK           0xFFFF0000u
#define EB_TP_REPEAT_SPACING_DEFAULT        0u

/* RATE_CONFIG (RW shadow); a gate of 0 acts as 1 */
#define EB_RATE_CONFIG_THRESHOLD_SHIFT      0
#define EB_RATE_CONFIG_THRESHOLD_MASK       0x000003FFu
#define EB_RATE_CONFIG_THRESHOLD_DEFAULT    1u
#define EB_RATE_CONFIG_GATE_SHIFT           16
#define EB_RATE_CONFIG_GATE_MASK            0xFFFF0000u
#define EB_RATE_CONFIG_GATE_DEFAULT         1u

/* SPY_CONFIG (RW shadow) */
#define EB_SPY_CONFIG_SOURCE_SHIFT          0
#define EB_SPY_CONFIG_SOURCE_MASK           0x00000001u
#define EB_SPY_CONFIG_SOURCE_DEFAULT        0u
#define EB_SPY_CONFIG_SOURCE_SAMPLE         0u
#define EB_SPY_CONFIG_SOURCE_RESULT         1u
#define EB_SPY_CONFIG_ON_ACCEPT_SHIFT       1
#define EB_SPY_CONFIG_ON_ACCEPT_MASK        0x00000002u
#define EB_SPY_CONFIG_ON_ACCEPT_DEFAULT     0u
#define EB_SPY_CONFIG_ON_TEST_PULSE_SHIFT   2
#define EB_SPY_CONFIG_ON_TEST_PULSE_MASK    0x00000004u
#define EB_SPY_CONFIG_ON_TEST_PULSE_DEFAULT 0u
#define EB_SPY_CONFIG_POST_SHIFT            8
#define EB_SPY_CONFIG_POST_MASK             0x0000FF00u
#define EB_SPY_CONFIG_POST_DEFAULT          16u

/* PLAYBACK_CONFIG (RW shadow), length minus 1 */
#define EB_PLAYBACK_CONFIG_ENABLE_SHIFT     0
#define EB_PLAYBACK_CONFIG_ENABLE_MASK      0x00000001u
#define EB_PLAYBACK_CONFIG_ENABLE_DEFAULT   0u
#define EB_PLAYBACK_CONFIG_LENGTH_SHIFT     8
#define EB_PLAYBACK_CONFIG_LENGTH_MASK      0x00001F00u
#define EB_PLAYBACK_CONFIG_LENGTH_DEFAULT   0u

/* LEARN_CONFIG (RW live); k values above 12 act as 12 */
#define EB_LEARN_CONFIG_ENABLE_SHIFT        0
#define EB_LEARN_CONFIG_ENABLE_MASK         0x00000001u
#define EB_LEARN_CONFIG_ENABLE_DEFAULT      0u
#define EB_LEARN_CONFIG_K_SHIFT             8
#define EB_LEARN_CONFIG_K_MASK              0x00000F00u
#define EB_LEARN_CONFIG_K_DEFAULT           0u
#define EB_LEARN_CONFIG_K_MAX               12u

/* LEARN_STATUS (RO); the orbit counts from 0 within the collecting gate */
#define EB_LEARN_STATUS_COLLECTING_SHIFT    0
#define EB_LEARN_STATUS_COLLECTING_MASK     0x00000001u
#define EB_LEARN_STATUS_INSTALLING_SHIFT    1
#define EB_LEARN_STATUS_INSTALLING_MASK     0x00000002u
#define EB_LEARN_STATUS_SETTLED_SHIFT       2
#define EB_LEARN_STATUS_SETTLED_MASK        0x00000004u
#define EB_LEARN_STATUS_CHANNEL_SHIFT       8
#define EB_LEARN_STATUS_CHANNEL_MASK        0x0000FF00u
#define EB_LEARN_STATUS_ORBIT_SHIFT         16
#define EB_LEARN_STATUS_ORBIT_MASK          0x0FFF0000u

/* INSTALL_COUNT and DISCARD_COUNT (RO), wrap at 2^32, cleared by
 * EB_COMMAND_CLEAR_COUNTERS */
#define EB_INSTALL_COUNT_VALUE_SHIFT        0
#define EB_INSTALL_COUNT_VALUE_MASK         0xFFFFFFFFu
#define EB_DISCARD_COUNT_VALUE_SHIFT        0
#define EB_DISCARD_COUNT_VALUE_MASK         0xFFFFFFFFu

/* TABLE_ADDR (RW live) selects entry (g, x) of the correction table. With
 * increment set, every TABLE_DATA access steps x, wrapping from 4095 to 0. */
#define EB_TABLE_ADDR_CROSSING_SHIFT        0
#define EB_TABLE_ADDR_CROSSING_MASK         0x00000FFFu
#define EB_TABLE_ADDR_CROSSING_DEFAULT      0u
#define EB_TABLE_ADDR_CHANNEL_SHIFT         16
#define EB_TABLE_ADDR_CHANNEL_MASK          0x00FF0000u
#define EB_TABLE_ADDR_CHANNEL_DEFAULT       0u
#define EB_TABLE_ADDR_INCREMENT_SHIFT       31
#define EB_TABLE_ADDR_INCREMENT_MASK        0x80000000u
#define EB_TABLE_ADDR_INCREMENT_DEFAULT     0u

/* TABLE_DATA (RW), a signed 13-bit correction, read sign-extended to 32 bits.
 * Byte strobe 0 writes bits 7:0 and strobe 1 bits 12:8. An access to a
 * channel the build does not have answers SLVERR. */
#define EB_TABLE_DATA_VALUE_SHIFT           0
#define EB_TABLE_DATA_VALUE_MASK            0x00001FFFu
#define EB_TABLE_DATA_VALUE_MIN             (-4096)
#define EB_TABLE_DATA_VALUE_MAX             4095

/* SET_LIMITS (RW shadow): train positions 1 to L1 use set 1, then up to L2
 * set 2, then up to L3 set 3, all others set 0 */
#define EB_SET_LIMITS_L1_SHIFT              0
#define EB_SET_LIMITS_L1_MASK               0x000000FFu
#define EB_SET_LIMITS_L1_DEFAULT            0u
#define EB_SET_LIMITS_L2_SHIFT              8
#define EB_SET_LIMITS_L2_MASK               0x0000FF00u
#define EB_SET_LIMITS_L2_DEFAULT            0u
#define EB_SET_LIMITS_L3_SHIFT              16
#define EB_SET_LIMITS_L3_MASK               0x00FF0000u
#define EB_SET_LIMITS_L3_DEFAULT            0u

/* INPUT_MODE (RW shadow): in oversampled mode lane 2p+1 carries the late
 * samples of the channels of lane 2p, and the channels of every odd slice
 * send time words */
#define EB_INPUT_MODE_OVERSAMPLED_SHIFT     0
#define EB_INPUT_MODE_OVERSAMPLED_MASK      0x00000001u
#define EB_INPUT_MODE_OVERSAMPLED_DEFAULT   0u

/* SEED_THRESHOLD (RW shadow): a jet element seeds a trigger object only above
 * T, so T = 4095 turns seeding off */
#define EB_SEED_THRESHOLD_VALUE_SHIFT       0
#define EB_SEED_THRESHOLD_VALUE_MASK        0x00000FFFu
#define EB_SEED_THRESHOLD_VALUE_DEFAULT     0u
#define EB_SEED_THRESHOLD_VALUE_OFF         4095u

/* LEARN_MASK (RW live): bit b of word w selects channel 32w + b for learning.
 * Bits of channels the build does not have read 0. */
#define EB_LEARN_MASK_WORD(channel)         ((unsigned)(channel) / 32u)
#define EB_LEARN_MASK_BIT(channel)          (1u << ((unsigned)(channel) % 32u))

/* Bunch pattern (RW shadow): bit b of word w marks crossing 32w + b empty */
#define EB_BUNCH_PATTERN_BASE               0x1000u
#define EB_BUNCH_PATTERN_WORDS              128u
#define EB_BUNCH_PATTERN(word)              (EB_BUNCH_PATTERN_BASE + 4u * (unsigned)(word))

/* Rate meters (RO), count of global channel g in the last gate */
#define EB_RATE_BASE                        0x3000u
#define EB_RATE(channel)                    (EB_RATE_BASE + 4u * (unsigned)(channel))
#define EB_RATE_COUNT_SHIFT                 0
#define EB_RATE_COUNT_MASK                  0x0000FFFFu

/* Channel and lane blocks: channel slot c of slice s, slot 15 is the lane */
#define EB_CHANNELS_PER_SLICE               15u
#define EB_BLOCK_BASE                       0x4000u
#define EB_SLICE_STRIDE                     0x0400u
#define EB_SLOT_STRIDE                      0x0040u
#define EB_LANE_SLOT                        15u
#define EB_CHANNEL_BLOCK(slice, slot) \
  (EB_BLOCK_BASE + EB_SLICE_STRIDE * (unsigned)(slice) + EB_SLOT_STRIDE * (unsigned)(slot))
#define EB_LANE_BLOCK(slice)                EB_CHANNEL_BLOCK((slice), EB_LANE_SLOT)
#define EB_GLOBAL_CHANNEL_BLOCK(channel) \
  EB_CHANNEL_BLOCK((unsigned)(channel) / EB_CHANNELS_PER_SLICE, \
                   (unsigned)(channel) % EB_CHANNELS_PER_SLICE)

/* Channel block words, offsets inside the block */
#define EB_CH_ALIGN                         0x00u
#define EB_CH_PED_CONFIG                    0x04u
#define EB_CH_PED_LOAD                      0x08u
#define EB_CH_PED_VALUE                     0x0Cu
#define EB_CH_PED_AVERAGE                   0x10u
#define EB_CH_COEF01                        0x14u
#define EB_CH_COEF23                        0x18u
#define EB_CH_COEF4                         0x1Cu
#define EB_CH_PEAK_THR                      0x20u
#define EB_CH_SAT_THR                       0x24u
#define EB_CH_RANGE_THR                     0x28u
#define EB_CH_CAL                           0x2Cu
#define EB_CH_NOISE_CUT                     0x30u
#define EB_CH_ZS_THR                        0x34u
#define EB_CH_BUNCH                         0x38u
#define EB_CH_STATUS                        0x3Cu

/* ALIGN (RW shadow) */
#define EB_CH_ALIGN_DELAY_SHIFT             0
#define EB_CH_ALIGN_DELAY_MASK              0x0000000Fu
#define EB_CH_ALIGN_DELAY_DEFAULT           0u
#define EB_CH_ALIGN_MASK_SHIFT              8
#define EB_CH_ALIGN_MASK_MASK               0x00000100u
#define EB_CH_ALIGN_MASK_DEFAULT            0u

/* PED_CONFIG and PED_LOAD (RW shadow); a PED_LOAD write arms a load at the
 * next commit */
#define EB_CH_PED_CONFIG_SHIFT_SHIFT        0
#define EB_CH_PED_CONFIG_SHIFT_MASK         0x00000007u
#define EB_CH_PED_CONFIG_SHIFT_DEFAULT      0u
#define EB_CH_PED_CONFIG_BAND_SHIFT         8
#define EB_CH_PED_CONFIG_BAND_MASK          0x0000FF00u
#define EB_CH_PED_CONFIG_BAND_DEFAULT       0u
#define EB_CH_PED_CONFIG_ENABLE_SHIFT       16
#define EB_CH_PED_CONFIG_ENABLE_MASK        0x00010000u
#define EB_CH_PED_CONFIG_ENABLE_DEFAULT     0u
#define EB_CH_PED_LOAD_VALUE_SHIFT          0
#define EB_CH_PED_LOAD_VALUE_MASK           0x00003FFFu
#define EB_CH_PED_LOAD_VALUE_DEFAULT        0u

/* PED_VALUE and PED_AVERAGE (RO), the average has 8 fraction bits */
#define EB_CH_PED_VALUE_VALUE_SHIFT         0
#define EB_CH_PED_VALUE_VALUE_MASK          0x00003FFFu
#define EB_CH_PED_AVERAGE_VALUE_SHIFT       0
#define EB_CH_PED_AVERAGE_VALUE_MASK        0x003FFFFFu

/* COEF01, COEF23, COEF4 (RW shadow), signed 10-bit coefficients */
#define EB_CH_COEF01_A0_SHIFT               0
#define EB_CH_COEF01_A0_MASK                0x000003FFu
#define EB_CH_COEF01_A0_DEFAULT             0u
#define EB_CH_COEF01_A1_SHIFT               16
#define EB_CH_COEF01_A1_MASK                0x03FF0000u
#define EB_CH_COEF01_A1_DEFAULT             0u
#define EB_CH_COEF23_A2_SHIFT               0
#define EB_CH_COEF23_A2_MASK                0x000003FFu
#define EB_CH_COEF23_A2_DEFAULT             1u
#define EB_CH_COEF23_A3_SHIFT               16
#define EB_CH_COEF23_A3_MASK                0x03FF0000u
#define EB_CH_COEF23_A3_DEFAULT             0u
#define EB_CH_COEF4_A4_SHIFT                0
#define EB_CH_COEF4_A4_MASK                 0x000003FFu
#define EB_CH_COEF4_A4_DEFAULT              0u
#define EB_CH_COEF4_DROP_SHIFT              16
#define EB_CH_COEF4_DROP_MASK               0x000F0000u
#define EB_CH_COEF4_DROP_DEFAULT            0u

/* PEAK_THR, SAT_THR, RANGE_THR (RW shadow) */
#define EB_CH_PEAK_THR_VALUE_SHIFT          0
#define EB_CH_PEAK_THR_VALUE_MASK           0x0000FFFFu
#define EB_CH_PEAK_THR_VALUE_DEFAULT        0u
#define EB_CH_SAT_THR_LOW_SHIFT             0
#define EB_CH_SAT_THR_LOW_MASK              0x00003FFFu
#define EB_CH_SAT_THR_LOW_DEFAULT           0u
#define EB_CH_SAT_THR_HIGH_SHIFT            16
#define EB_CH_SAT_THR_HIGH_MASK             0x3FFF0000u
#define EB_CH_SAT_THR_HIGH_DEFAULT          0u
#define EB_CH_RANGE_THR_MID_SHIFT           0
#define EB_CH_RANGE_THR_MID_MASK            0x0000FFFFu
#define EB_CH_RANGE_THR_MID_DEFAULT         0u
#define EB_CH_RANGE_THR_HIGH_SHIFT          16
#define EB_CH_RANGE_THR_HIGH_MASK           0xFFFF0000u
#define EB_CH_RANGE_THR_HIGH_DEFAULT        0u

/* CAL, NOISE_CUT, ZS_THR (RW shadow) */
#define EB_CH_CAL_OFFSET_SHIFT              0
#define EB_CH_CAL_OFFSET_MASK               0x0000FFFFu
#define EB_CH_CAL_OFFSET_DEFAULT            0u
#define EB_CH_CAL_SLOPE_SHIFT               16
#define EB_CH_CAL_SLOPE_MASK                0x0FFF0000u
#define EB_CH_CAL_SLOPE_DEFAULT             256u
#define EB_CH_NOISE_CUT_VALUE_SHIFT         0
#define EB_CH_NOISE_CUT_VALUE_MASK          0x000003FFu
#define EB_CH_NOISE_CUT_VALUE_DEFAULT       0u
#define EB_CH_ZS_THR_VALUE_SHIFT            0
#define EB_CH_ZS_THR_VALUE_MASK             0x00003FFFu
#define EB_CH_ZS_THR_VALUE_DEFAULT          0u

/* BUNCH (RW shadow): apply the correction; write 1 to install to arm setting
 * the installed bit at the next commit (reads 1 while armed); installed is RO */
#define EB_CH_BUNCH_APPLY_SHIFT             0
#define EB_CH_BUNCH_APPLY_MASK              0x00000001u
#define EB_CH_BUNCH_APPLY_DEFAULT           0u
#define EB_CH_BUNCH_INSTALL_SHIFT           1
#define EB_CH_BUNCH_INSTALL_MASK            0x00000002u
#define EB_CH_BUNCH_INSTALL_DEFAULT         0u
#define EB_CH_BUNCH_INSTALLED_SHIFT         8
#define EB_CH_BUNCH_INSTALLED_MASK          0x00000100u

/* CH_STATUS (live): sticky error is RW1C, software mask active is RO */
#define EB_CH_STATUS_ERROR_SHIFT            0
#define EB_CH_STATUS_ERROR_MASK             0x00000001u
#define EB_CH_STATUS_SOFT_MASK_SHIFT        1
#define EB_CH_STATUS_SOFT_MASK_MASK         0x00000002u

/* Lane block words, offsets inside the block */
#define EB_LANE_STATUS                      0x00u
#define EB_LANE_ERRORS                      0x04u
#define EB_LANE_STICKY                      0x08u
#define EB_LANE_SPY_ADDR                    0x10u
#define EB_LANE_SPY_DATA                    0x14u
#define EB_LANE_PLAYBACK_ADDR               0x18u
#define EB_LANE_PLAYBACK_DATA               0x1Cu

/* LANE_STATUS (RO) */
#define EB_LANE_STATUS_STATE_SHIFT          0
#define EB_LANE_STATUS_STATE_MASK           0x00000003u
#define EB_LANE_STATUS_STATE_UNLOCKED       0u
#define EB_LANE_STATUS_STATE_CHECK          1u
#define EB_LANE_STATUS_STATE_LOCKED         2u
#define EB_LANE_STATUS_SKEW_SHIFT           4
#define EB_LANE_STATUS_SKEW_MASK            0x000000F0u

/* LANE_ERRORS (RO), both counts saturate, cleared by
 * EB_COMMAND_CLEAR_COUNTERS */
#define EB_LANE_ERRORS_PARITY_SHIFT         0
#define EB_LANE_ERRORS_PARITY_MASK          0x0000FFFFu
#define EB_LANE_ERRORS_MARKER_SHIFT         16
#define EB_LANE_ERRORS_MARKER_MASK          0xFFFF0000u

/* LANE_STICKY (RW1C live) */
#define EB_LANE_STICKY_ERROR_SHIFT          0
#define EB_LANE_STICKY_ERROR_MASK           0x00000001u

/* Spy and playback access (live). The word address is crossing * 16 + c and
 * steps by one with every SPY_DATA read or PLAYBACK_DATA write. */
#define EB_LANE_SPY_ADDR_VALUE_SHIFT        0
#define EB_LANE_SPY_ADDR_VALUE_MASK         0x000001FFu
#define EB_LANE_SPY_DATA_VALUE_SHIFT        0
#define EB_LANE_SPY_DATA_VALUE_MASK         0x0000FFFFu
#define EB_LANE_PLAYBACK_ADDR_VALUE_SHIFT   0
#define EB_LANE_PLAYBACK_ADDR_VALUE_MASK    0x000001FFu
#define EB_LANE_PLAYBACK_DATA_VALUE_SHIFT   0
#define EB_LANE_PLAYBACK_DATA_VALUE_MASK    0x0000FFFFu
#define EB_SPY_WORD(crossing, slot)         ((unsigned)(crossing) * 16u + (unsigned)(slot))

/* Coefficient-set blocks (RW shadow): set k (1 to 3) of channel c (0 to 14)
 * of slice s. Set 0 is COEF01, COEF23 and COEF4 of the channel block. Set 0,
 * word 3 of a set, slot 15 and slices the build does not have answer SLVERR.
 * The fields are those of EB_CH_COEF01, EB_CH_COEF23 and EB_CH_COEF4, without
 * the drop count, which only the channel block holds. */
#define EB_SET_BLOCK_BASE                   0x8000u
#define EB_SET_STRIDE                       0x0010u
#define EB_SET_BLOCK(slice, slot) \
  (EB_SET_BLOCK_BASE + EB_SLICE_STRIDE * (unsigned)(slice) + EB_SLOT_STRIDE * (unsigned)(slot))
#define EB_SET_COEF(slice, slot, set) \
  (EB_SET_BLOCK((slice), (slot)) + EB_SET_STRIDE * (unsigned)(set))
#define EB_SET_COEF01                       0x0u
#define EB_SET_COEF23                       0x4u
#define EB_SET_COEF4                        0x8u

#endif /* EB_REGS_H */
