/* ----------------------------------------------------------------------------
 * eo_regs.h : register map, fields and counter indices
 * ------------------------------------------------------------------------- */

#ifndef EO_REGS_H
#define EO_REGS_H

/* ============================================================================
 * Register addresses
 * ========================================================================= */

#define EO_ID                           0x0000u
#define EO_CONFIG                       0x0004u
#define EO_CTRL                         0x0008u
#define EO_GRANT_LEAD                   0x000Cu
#define EO_STATUS                       0x0010u
#define EO_TIMER                        0x0014u
#define EO_FRAME_LOAD                   0x0018u
#define EO_SWITCH_FRAME                 0x0020u
#define EO_SWITCH_CTRL                  0x0024u
#define EO_CAL_STATUS                   0x0028u
#define EO_CAL_ACCESS                   0x0030u
#define EO_ENGINE_CTRL                  0x0060u
#define EO_ENGINE_STATUS                0x0064u
#define EO_ENGINE_CYCLES                0x0068u
#define EO_PERM_COUNT                   0x006Cu
#define EO_INT_STATUS                   0x0070u
#define EO_INT_ENABLE                   0x0074u

/* Windows */
#define EO_CAL_DATA_BASE                0x0040u
#define EO_CAL_DATA_WORDS               8u
#define EO_PORT_CTRL_BASE               0x0100u
#define EO_PORT_STATUS_BASE             0x0180u
#define EO_CREDIT_INIT_BASE             0x0200u
#define EO_CREDIT_POOL_BASE             0x0280u
#define EO_PORT_STRIDE                  0x0004u
#define EO_DEMAND_BASE                  0x1000u
#define EO_DEMAND_ROW_ENTRIES           32u
#define EO_COUNTER_BASE                 0x2000u
#define EO_COUNTER_PORT_STRIDE          0x0040u
#define EO_COUNTER_STRIDE               0x0004u

#define EO_CAL_DATA(k)                  (EO_CAL_DATA_BASE + 4u * (unsigned)(k))
#define EO_PORT_CTRL(p)                 (EO_PORT_CTRL_BASE + EO_PORT_STRIDE * (unsigned)(p))
#define EO_PORT_STATUS(p)               (EO_PORT_STATUS_BASE + EO_PORT_STRIDE * (unsigned)(p))
#define EO_CREDIT_INIT(p)               (EO_CREDIT_INIT_BASE + EO_PORT_STRIDE * (unsigned)(p))
#define EO_CREDIT_POOL(p)               (EO_CREDIT_POOL_BASE + EO_PORT_STRIDE * (unsigned)(p))
#define EO_DEMAND(i, j)                                                        \
  (EO_DEMAND_BASE + 4u * (EO_DEMAND_ROW_ENTRIES * (unsigned)(i) + (unsigned)(j)))
#define EO_COUNTER(p, c)                                                       \
  (EO_COUNTER_BASE + EO_COUNTER_PORT_STRIDE * (unsigned)(p) +                 \
   EO_COUNTER_STRIDE * (unsigned)(c))

/* ============================================================================
 * Fields, as shift and mask in place
 * ========================================================================= */

/* ID */
#define EO_ID_VALUE                     0x454F0100u

/* CONFIG */
#define EO_CONFIG_PORTS_SHIFT           0u
#define EO_CONFIG_PORTS_MASK            0x0000007Fu
#define EO_CONFIG_BEATS_SHIFT           8u
#define EO_CONFIG_BEATS_MASK            0x00000F00u
#define EO_CONFIG_SLOTS_SHIFT           16u
#define EO_CONFIG_SLOTS_MASK            0x0FFF0000u

/* CTRL */
#define EO_CTRL_ENABLE_SHIFT            0u
#define EO_CTRL_ENABLE_MASK             0x00000001u
#define EO_CTRL_BE_ENABLE_SHIFT         1u
#define EO_CTRL_BE_ENABLE_MASK          0x00000002u

/* GRANT_LEAD */
#define EO_GRANT_LEAD_G_SHIFT           0u
#define EO_GRANT_LEAD_G_MASK            0x0000003Fu
#define EO_GRANT_LEAD_MIN               2u
#define EO_GRANT_LEAD_MAX               57u
#define EO_GRANT_LEAD_RESET             16u

/* STATUS */
#define EO_STATUS_RING_EMPTY_SHIFT      0u
#define EO_STATUS_RING_EMPTY_MASK       0x00000001u
#define EO_STATUS_ENGINE_BUSY_SHIFT     1u
#define EO_STATUS_ENGINE_BUSY_MASK      0x00000002u

/* TIMER */
#define EO_TIMER_SLOT_SHIFT             0u
#define EO_TIMER_SLOT_MASK              0x000003FFu
#define EO_TIMER_FRAME_SHIFT            16u
#define EO_TIMER_FRAME_MASK             0xFFFF0000u

/* FRAME_LOAD */
#define EO_FRAME_LOAD_FRAME_SHIFT       0u
#define EO_FRAME_LOAD_FRAME_MASK        0x0000FFFFu

/* SWITCH_FRAME */
#define EO_SWITCH_FRAME_F_SHIFT         0u
#define EO_SWITCH_FRAME_F_MASK          0x0000FFFFu

/* SWITCH_CTRL, exactly one bit per write */
#define EO_SWITCH_CTRL_ARM_SHIFT        0u
#define EO_SWITCH_CTRL_ARM_MASK         0x00000001u
#define EO_SWITCH_CTRL_DISARM_SHIFT     1u
#define EO_SWITCH_CTRL_DISARM_MASK      0x00000002u
#define EO_SWITCH_CTRL_COMMIT_VALID_SHIFT 2u
#define EO_SWITCH_CTRL_COMMIT_VALID_MASK  0x00000004u

/* CAL_STATUS */
#define EO_CAL_STATUS_ACTIVE_VALID_SHIFT 0u
#define EO_CAL_STATUS_ACTIVE_VALID_MASK  0x00000001u
#define EO_CAL_STATUS_ACTIVE_BANK_SHIFT  1u
#define EO_CAL_STATUS_ACTIVE_BANK_MASK   0x00000002u
#define EO_CAL_STATUS_SHADOW_VALID_SHIFT 2u
#define EO_CAL_STATUS_SHADOW_VALID_MASK  0x00000004u
#define EO_CAL_STATUS_ARMED_SHIFT        3u
#define EO_CAL_STATUS_ARMED_MASK         0x00000008u
#define EO_CAL_STATUS_DRAINING_SHIFT     4u
#define EO_CAL_STATUS_DRAINING_MASK      0x00000010u

/* CAL_ACCESS */
#define EO_CAL_ACCESS_ROW_SHIFT         0u
#define EO_CAL_ACCESS_ROW_MASK          0x000003FFu
#define EO_CAL_ACCESS_WRITE_SHIFT       16u
#define EO_CAL_ACCESS_WRITE_MASK        0x00010000u
#define EO_CAL_ACCESS_ACTIVE_SHIFT      17u
#define EO_CAL_ACCESS_ACTIVE_MASK       0x00020000u

/* CAL_DATA, byte b of word k is output 4k + b */
#define EO_CAL_DATA_OUTPUTS_PER_WORD    4u
#define EO_CAL_BYTE_SHIFT(b)            (8u * (unsigned)(b))
#define EO_CAL_BYTE_SELECT_SHIFT        0u
#define EO_CAL_BYTE_SELECT_MASK         0x1Fu
#define EO_CAL_BYTE_RESERVED_SHIFT      7u
#define EO_CAL_BYTE_RESERVED_MASK       0x80u

/* ENGINE_CTRL */
#define EO_ENGINE_CTRL_START_SHIFT      0u
#define EO_ENGINE_CTRL_START_MASK       0x00000001u
#define EO_ENGINE_CTRL_ABORT_SHIFT      1u
#define EO_ENGINE_CTRL_ABORT_MASK       0x00000002u

/* ENGINE_STATUS */
#define EO_ENGINE_STATUS_BUSY_SHIFT           0u
#define EO_ENGINE_STATUS_BUSY_MASK            0x00000001u
#define EO_ENGINE_STATUS_DONE_SHIFT           1u
#define EO_ENGINE_STATUS_DONE_MASK            0x00000002u
#define EO_ENGINE_STATUS_DEMAND_ERROR_SHIFT   2u
#define EO_ENGINE_STATUS_DEMAND_ERROR_MASK    0x00000004u
#define EO_ENGINE_STATUS_INTERNAL_ERROR_SHIFT 3u
#define EO_ENGINE_STATUS_INTERNAL_ERROR_MASK  0x00000008u
#define EO_ENGINE_STATUS_ERROR_INDEX_SHIFT    8u
#define EO_ENGINE_STATUS_ERROR_INDEX_MASK     0x00003F00u

/* INT_STATUS and INT_ENABLE */
#define EO_INT_PORT_ALARM_SHIFT         0u
#define EO_INT_PORT_ALARM_MASK          0x00000001u
#define EO_INT_ENGINE_DONE_SHIFT        1u
#define EO_INT_ENGINE_DONE_MASK         0x00000002u
#define EO_INT_DEMAND_ERROR_SHIFT       2u
#define EO_INT_DEMAND_ERROR_MASK        0x00000004u
#define EO_INT_INTERNAL_ERROR_SHIFT     3u
#define EO_INT_INTERNAL_ERROR_MASK      0x00000008u
#define EO_INT_SWITCH_DONE_SHIFT        4u
#define EO_INT_SWITCH_DONE_MASK         0x00000010u
#define EO_INT_SWITCH_MISSED_SHIFT      5u
#define EO_INT_SWITCH_MISSED_MASK       0x00000020u
#define EO_INT_ALL_MASK                 0x0000003Fu

/* PORT_CTRL */
#define EO_PORT_CTRL_RX_EN_SHIFT        0u
#define EO_PORT_CTRL_RX_EN_MASK         0x00000001u
#define EO_PORT_CTRL_TX_EN_SHIFT        1u
#define EO_PORT_CTRL_TX_EN_MASK         0x00000002u
#define EO_PORT_CTRL_PORT_RESET_SHIFT   2u
#define EO_PORT_CTRL_PORT_RESET_MASK    0x00000004u
#define EO_PORT_CTRL_BE_RESET_SHIFT     3u
#define EO_PORT_CTRL_BE_RESET_MASK      0x00000008u

/* PORT_STATUS */
#define EO_PORT_STATUS_SYNC_SHIFT             0u
#define EO_PORT_STATUS_SYNC_MASK              0x00000001u
#define EO_PORT_STATUS_DELINEATION_LOSS_SHIFT 1u
#define EO_PORT_STATUS_DELINEATION_LOSS_MASK  0x00000002u
#define EO_PORT_STATUS_SKEW_EARLY_SHIFT       2u
#define EO_PORT_STATUS_SKEW_EARLY_MASK        0x00000004u
#define EO_PORT_STATUS_SKEW_LATE_SHIFT        3u
#define EO_PORT_STATUS_SKEW_LATE_MASK         0x00000008u
#define EO_PORT_STATUS_CREDIT_ERROR_SHIFT     4u
#define EO_PORT_STATUS_CREDIT_ERROR_MASK      0x00000010u
#define EO_PORT_STATUS_ALARM_MASK             0x0000001Eu

/* CREDIT_INIT and CREDIT_POOL */
#define EO_CREDIT_INIT_POOL_SHIFT       0u
#define EO_CREDIT_INIT_POOL_MASK        0x0000FFFFu
#define EO_CREDIT_INIT_MAX              32767u
#define EO_CREDIT_POOL_POOL_SHIFT       0u
#define EO_CREDIT_POOL_POOL_MASK        0x0000FFFFu

/* DEMAND */
#define EO_DEMAND_R_SHIFT               0u
#define EO_DEMAND_R_MASK                0x000003FFu

/* ============================================================================
 * Counter indices
 * ========================================================================= */

#define EO_CNT_RX_GOOD                  0u
#define EO_CNT_RX_CRC_ERROR             1u
#define EO_CNT_RX_DROP                  2u
#define EO_CNT_DELINEATION_LOSS         3u
#define EO_CNT_TX_DATA                  4u
#define EO_CNT_TX_IDLE                  5u
#define EO_CNT_MISSING                  6u
#define EO_CNT_UNUSED_GRANT             7u
#define EO_CNT_REQUEST_ERROR            8u
#define EO_NUM_COUNTERS                 9u

#endif /* EO_REGS_H */
