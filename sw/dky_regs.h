#ifndef DKY_REGS_H
#define DKY_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define DKY_ID                      0x0000u
#define DKY_BUILD                   0x0004u
#define DKY_RUN_MODE                0x0008u
#define DKY_COMMIT                  0x000Cu
#define DKY_STATUS                  0x0010u
#define DKY_STICKY                  0x0014u
#define DKY_COUNTER_CLEAR           0x0018u
#define DKY_ORBIT_LEN               0x0040u
#define DKY_BCID_PRESET             0x0044u
#define DKY_LATENCY                 0x0048u
#define DKY_WINDOW                  0x004Cu
#define DKY_TRIGGER                 0x0050u
#define DKY_CAL                     0x0054u
#define DKY_SAT_LEVEL               0x0058u
#define DKY_PILEUP                  0x005Cu
#define DKY_HIT_OPTIONS             0x0060u
#define DKY_PEDESTAL                0x0064u
#define DKY_NOISE_DEFAULT           0x0068u
#define DKY_SHADOW_BASELINE         0x006Cu
#define DKY_EDGE_LEFT_0             0x0070u
#define DKY_EDGE_LEFT_1             0x0074u
#define DKY_EDGE_RIGHT_0            0x0078u
#define DKY_EDGE_RIGHT_1            0x007Cu
#define DKY_TP_CTRL                 0x00C0u
#define DKY_TP_THRESHOLD            0x00C4u
#define DKY_OF_CTRL                 0x00C8u
#define DKY_OF_TIME_MIN             0x00CCu

/* SELF-TEST */
#define DKY_ST_CTRL                 0x0080u
#define DKY_ST_PED_LOW              0x0084u
#define DKY_ST_PED_HIGH             0x0088u
#define DKY_ST_COUNT                0x008Cu
#define DKY_ST_EXPECT(j)            (0x0090u + 4u * (uint32_t)(j))
#define DKY_ST_MISMATCH(j)          (0x00A0u + 4u * (uint32_t)(j))
#define DKY_ST_SHAPE(s, i)          (0x0400u + 4u * (16u * (uint32_t)(s) + (uint32_t)(i)))

/* OPTIMAL FILTER, set s is 0..3, coefficient i is 0..7, OF_SET_k exists for k < DKY_OF_SET_WORDS */
#define DKY_OF_SETS                 4u
#define DKY_OF_TAPS                 8u
#define DKY_OF_COEF_A(s, i)         (0x0500u + 0x40u * (uint32_t)(s) + 4u * (uint32_t)(i))
#define DKY_OF_COEF_B(s, i)         (0x0520u + 0x40u * (uint32_t)(s) + 4u * (uint32_t)(i))
#define DKY_OF_SET(k)               (0x0600u + 4u * (uint32_t)(k))
#define DKY_OF_SET_WORDS(n)         (((uint32_t)(n) + 15u) / 16u)
#define DKY_OF_SET_OF_CHANNEL(ch)   DKY_OF_SET((uint32_t)(ch) / 16u)

/* COUNTERS AND READBACK */
#define DKY_ACCEPTED                0x0100u
#define DKY_REJECTED_MODE           0x0104u
#define DKY_REJECTED_FULL           0x0108u
#define DKY_REJECTED_SPACING        0x010Cu
#define DKY_TRUNCATED_EVENTS        0x0110u
#define DKY_LB_CORRECTED            0x0114u
#define DKY_LB_UNCORRECTABLE        0x0118u
#define DKY_DR_CORRECTED            0x011Cu
#define DKY_DR_UNCORRECTABLE        0x0120u
#define DKY_TMR_CORRECTED           0x0124u
#define DKY_STROBE_PHASE_ERRORS     0x0128u
#define DKY_PHASE_REALIGNS          0x012Cu
#define DKY_BCR_MISALIGNED          0x0130u
#define DKY_DR_HIGH_WATER           0x0134u
#define DKY_BCID                    0x0138u
#define DKY_ORBIT                   0x013Cu
#define DKY_EVENT_COUNT             0x0140u
#define DKY_OUTSTANDING             0x0144u
#define DKY_COUNTER_FIRST           DKY_ACCEPTED
#define DKY_COUNTER_LAST            DKY_BCR_MISALIGNED

/* PER-CHANNEL REGISTERS, ch is 0..NUM_CHANNELS-1 or DKY_SHADOW_CHANNEL(j) */
#define DKY_SHADOW_CHANNEL(j)       (128u + (uint32_t)(j))
#define DKY_CH_BASE(ch)             (0x1000u + 0x20u * (uint32_t)(ch))
#define DKY_CH_CTRL(ch)             (DKY_CH_BASE(ch) + 0x00u)
#define DKY_CH_THRESHOLD(ch)        (DKY_CH_BASE(ch) + 0x04u)
#define DKY_CH_COEF_A(ch)           (DKY_CH_BASE(ch) + 0x08u)
#define DKY_CH_COEF_B(ch)           (DKY_CH_BASE(ch) + 0x0Cu)
#define DKY_CH_COEF_G(ch)           (DKY_CH_BASE(ch) + 0x10u)
#define DKY_CH_NEIGHBORS_0(ch)      (DKY_CH_BASE(ch) + 0x14u)
#define DKY_CH_NEIGHBORS_1(ch)      (DKY_CH_BASE(ch) + 0x18u)
#define DKY_LANE_BASE(ch)           (0x3000u + 0x10u * (uint32_t)(ch))
#define DKY_CH_PEDESTAL(ch)         (DKY_LANE_BASE(ch) + 0x0u)
#define DKY_CH_NOISE(ch)            (DKY_LANE_BASE(ch) + 0x4u)
#define DKY_CH_HIT_COUNT(ch)        (DKY_LANE_BASE(ch) + 0x8u)
#define DKY_CH_STATUS(ch)           (DKY_LANE_BASE(ch) + 0xCu)

/* FIELDS */
#define DKY_ID_VALUE                        0x444B5A01u

#define DKY_BUILD_NUM_CHANNELS_SHIFT        0
#define DKY_BUILD_NUM_CHANNELS_MASK         0x000000FFu
#define DKY_BUILD_NUM_NEIGHBORS_SHIFT       8
#define DKY_BUILD_NUM_NEIGHBORS_MASK        0x00000F00u
#define DKY_BUILD_NUM_LANES_SHIFT           12
#define DKY_BUILD_NUM_LANES_MASK            0x0000F000u
#define DKY_BUILD_LATENCY_DEPTH_SHIFT       16
#define DKY_BUILD_LATENCY_DEPTH_MASK        0x03FF0000u

#define DKY_RUN_MODE_SHIFT                  0
#define DKY_RUN_MODE_MASK                   0x00000003u
#define DKY_RUN_MODE_OFF                    0u
#define DKY_RUN_MODE_PEDESTAL               1u
#define DKY_RUN_MODE_RUN                    2u
#define DKY_RUN_MODE_RESET                  DKY_RUN_MODE_OFF

#define DKY_COMMIT_REQUEST                  0x00000001u
#define DKY_COMMIT_PENDING                  0x00000001u

#define DKY_STATUS_LOCKED                   0x00000001u
#define DKY_STATUS_COMMIT_PENDING           0x00000002u
#define DKY_STATUS_BACK_END_ACTIVE          0x00000004u
#define DKY_STATUS_ALARM                    0x00000008u
#define DKY_STATUS_OUTSTANDING_SHIFT        4
#define DKY_STATUS_OUTSTANDING_MASK         0x000001F0u
#define DKY_STATUS_OF_BUSY                  0x00000200u

#define DKY_STICKY_STROBE_PHASE             0x00000001u
#define DKY_STICKY_REALIGN                  0x00000002u
#define DKY_STICKY_LB_UNCORRECTABLE         0x00000004u
#define DKY_STICKY_DR_UNCORRECTABLE         0x00000008u
#define DKY_STICKY_SELFTEST                 0x00000010u
#define DKY_STICKY_TMR_CORRECTED            0x00000020u
#define DKY_STICKY_BCR_MISALIGNED           0x00000040u
#define DKY_STICKY_TRUNCATED                0x00000080u
#define DKY_STICKY_L1A_REJECTED             0x00000100u
#define DKY_STICKY_ALARM_MASK               0x0000001Cu
#define DKY_STICKY_MASK                     0x000001FFu

#define DKY_ORBIT_LEN_SHIFT                 0
#define DKY_ORBIT_LEN_MASK                  0x00000FFFu
#define DKY_ORBIT_LEN_RESET                 3564u

#define DKY_BCID_PRESET_SHIFT               0
#define DKY_BCID_PRESET_MASK                0x00000FFFu
#define DKY_BCID_PRESET_RESET               0u

/* LATENCY resets to the build's LATENCY_DEPTH */
#define DKY_LATENCY_SHIFT                   0
#define DKY_LATENCY_MASK                    0x000003FFu
#define DKY_LATENCY_MIN                     16u

#define DKY_WINDOW_W_MINUS_1_SHIFT          0
#define DKY_WINDOW_W_MINUS_1_MASK           0x00000007u
#define DKY_WINDOW_OFFSET_SHIFT             4
#define DKY_WINDOW_OFFSET_MASK              0x00000070u
#define DKY_WINDOW_KEEP_ALL_SHIFT           8
#define DKY_WINDOW_KEEP_ALL_MASK            0x00000100u
#define DKY_WINDOW_RESET                    0x00000024u

#define DKY_TRIGGER_MIN_SPACING_SHIFT       0
#define DKY_TRIGGER_MIN_SPACING_MASK        0x000000FFu
#define DKY_TRIGGER_RESET                   0x00000001u

#define DKY_CAL_DELAY_SHIFT                 0
#define DKY_CAL_DELAY_MASK                  0x000000FFu
#define DKY_CAL_GATE_SHIFT                  8
#define DKY_CAL_GATE_MASK                   0x00000F00u
#define DKY_CAL_RESET                       0x00000400u

#define DKY_SAT_LEVEL_SHIFT                 0
#define DKY_SAT_LEVEL_MASK                  0x00003FFFu
#define DKY_SAT_LEVEL_RESET                 16383u

#define DKY_PILEUP_STEP_SHIFT               0
#define DKY_PILEUP_STEP_MASK                0x00003FFFu
#define DKY_PILEUP_WINDOW_SHIFT             16
#define DKY_PILEUP_WINDOW_MASK              0x000F0000u
#define DKY_PILEUP_RESET                    1000u

#define DKY_HIT_OPTIONS_PEAK_ONLY_SHIFT     0
#define DKY_HIT_OPTIONS_PEAK_ONLY_MASK      0x00000001u
#define DKY_HIT_OPTIONS_MIN_TOT_SHIFT       4
#define DKY_HIT_OPTIONS_MIN_TOT_MASK        0x00000030u
#define DKY_HIT_OPTIONS_RESET               0u

#define DKY_PEDESTAL_K_SHIFT                0
#define DKY_PEDESTAL_K_MASK                 0x0000000Fu
#define DKY_PEDESTAL_DECIM_SHIFT            4
#define DKY_PEDESTAL_DECIM_MASK             0x00000070u
#define DKY_PEDESTAL_RESET                  0x00000008u

#define DKY_NOISE_DEFAULT_SHIFT             0
#define DKY_NOISE_DEFAULT_MASK              0x0000FFFFu
#define DKY_NOISE_DEFAULT_RESET             1024u

#define DKY_SHADOW_BASELINE_SHIFT           0
#define DKY_SHADOW_BASELINE_MASK            0x00003FFFu
#define DKY_SHADOW_BASELINE_RESET           400u

/* EDGE entry i sits in byte i mod 4 of EDGE_*_0 (i < 4) or EDGE_*_1 */
#define DKY_EDGE_ENTRY_SHIFT(i)             (8 * ((i) % 4))
#define DKY_EDGE_ENTRY_ENABLE               0x80u
#define DKY_EDGE_ENTRY_CHANNEL_MASK         0x7Fu
#define DKY_EDGE_RESET                      0u

#define DKY_TP_CTRL_ENABLE_SHIFT            0
#define DKY_TP_CTRL_ENABLE_MASK             0x00000001u
#define DKY_TP_CTRL_SHIFT_SHIFT             4
#define DKY_TP_CTRL_SHIFT_MASK              0x00000070u
#define DKY_TP_CTRL_RESET                   0u

#define DKY_TP_THRESHOLD_SHIFT              0
#define DKY_TP_THRESHOLD_MASK               0x00000FFFu
#define DKY_TP_THRESHOLD_RESET              4u

#define DKY_OF_CTRL_ENABLE_SHIFT            0
#define DKY_OF_CTRL_ENABLE_MASK             0x00000001u
#define DKY_OF_CTRL_RECORDS_ONLY_SHIFT      1
#define DKY_OF_CTRL_RECORDS_ONLY_MASK       0x00000002u
#define DKY_OF_CTRL_RESET                   0u

#define DKY_OF_TIME_MIN_SHIFT               0
#define DKY_OF_TIME_MIN_MASK                0x0001FFFFu
#define DKY_OF_TIME_MIN_RESET               400u

/* OF_COEF holds S3.12, so 0x1000 is 1.0 */
#define DKY_OF_COEF_MASK                    0x0000FFFFu
#define DKY_OF_COEF_ONE                     0x00001000u
#define DKY_OF_COEF_RESET                   0u

#define DKY_OF_SET_SHIFT(ch)                (2 * ((ch) % 16))
#define DKY_OF_SET_MASK(ch)                 (0x3u << DKY_OF_SET_SHIFT(ch))
#define DKY_OF_SET_RESET                    0u

#define DKY_ST_CTRL_ENABLE_SHIFT            0
#define DKY_ST_CTRL_ENABLE_MASK             0x00000001u
#define DKY_ST_CTRL_START_BCID_SHIFT        4
#define DKY_ST_CTRL_START_BCID_MASK         0x0000FFF0u
#define DKY_ST_CTRL_PERIOD_SHIFT            16
#define DKY_ST_CTRL_PERIOD_MASK             0x00FF0000u
#define DKY_ST_CTRL_SHAPE_SHIFT(j)          (24 + 2 * (j))
#define DKY_ST_CTRL_SHAPE_MASK(j)           (0x3u << DKY_ST_CTRL_SHAPE_SHIFT(j))
#define DKY_ST_CTRL_RESET                   0u
#define DKY_ST_PED_MASK                     0x00FFFFFFu
#define DKY_ST_PED_LOW_RESET                0u
#define DKY_ST_PED_HIGH_RESET               0x00FFFFFFu
#define DKY_ST_EXPECT_HIT_SHIFT             0
#define DKY_ST_EXPECT_HIT_MASK              0x0000FFFFu
#define DKY_ST_EXPECT_KEEP_SHIFT            16
#define DKY_ST_EXPECT_KEEP_MASK             0xFFFF0000u
#define DKY_ST_EXPECT_RESET                 0u
#define DKY_ST_COUNT_CHECKED_SHIFT          0
#define DKY_ST_COUNT_CHECKED_MASK           0x0000FFFFu
#define DKY_ST_COUNT_SUPPRESSED_SHIFT       16
#define DKY_ST_COUNT_SUPPRESSED_MASK        0xFFFF0000u
#define DKY_ST_MISMATCH_MASK                0x0000FFFFu
#define DKY_ST_SHAPE_MASK                   0x00003FFFu
#define DKY_ST_SHAPE_RESET                  0u

#define DKY_DR_HIGH_WATER_MASK              0x000001FFu
#define DKY_BCID_MASK                       0x00000FFFu
#define DKY_ORBIT_MASK                      0x000FFFFFu
#define DKY_EVENT_COUNT_MASK                0x00FFFFFFu
#define DKY_OUTSTANDING_MASK                0x0000001Fu

/* PER-CHANNEL FIELDS */
#define DKY_CH_CTRL_MASK_SHIFT              0
#define DKY_CH_CTRL_MASK_MASK               0x00000001u
#define DKY_CH_CTRL_THR_NOISE_MODE_SHIFT    1
#define DKY_CH_CTRL_THR_NOISE_MODE_MASK     0x00000002u
#define DKY_CH_CTRL_TP_ENABLE_SHIFT         2
#define DKY_CH_CTRL_TP_ENABLE_MASK          0x00000004u
#define DKY_CH_CTRL_RESET                   0x00000004u

#define DKY_CH_THRESHOLD_COUNTS_SHIFT       0
#define DKY_CH_THRESHOLD_COUNTS_MASK        0x00000FFFu
#define DKY_CH_THRESHOLD_MULT_SHIFT         16
#define DKY_CH_THRESHOLD_MULT_MASK          0x00FF0000u
#define DKY_CH_THRESHOLD_RESET              0x00500014u

#define DKY_CH_COEF_MASK                    0x0000FFFFu
#define DKY_CH_COEF_A_RESET                 0u
#define DKY_CH_COEF_B_RESET                 0u
#define DKY_CH_COEF_G_RESET                 0x00000400u

#define DKY_CH_NEIGHBOR_SHIFT(i)            (8 * ((i) % 4))
#define DKY_CH_NEIGHBOR_EDGE_LEFT(k)        (0xE0u + (uint32_t)(k))
#define DKY_CH_NEIGHBOR_EDGE_RIGHT(k)       (0xE8u + (uint32_t)(k))
#define DKY_CH_NEIGHBOR_NONE                0xFFu
#define DKY_CH_NEIGHBORS_RESET              0xFFFFFFFFu

#define DKY_CH_PEDESTAL_MASK                0x00FFFFFFu
#define DKY_CH_NOISE_MASK                   0x0000FFFFu
#define DKY_CH_HIT_COUNT_MASK               0x0000FFFFu
#define DKY_CH_STATUS_ACQUIRING             0x00000001u
#define DKY_CH_STATUS_MASKED                0x00000002u

#endif
