// ============================================================================
// agr_regs.h: register offsets and fields of the block
// ============================================================================
#ifndef AGR_REGS_H
#define AGR_REGS_H

#include <stdint.h>

// Field masks are given in place, so (value & MASK) >> SHIFT extracts a field.

#define AGR_ID_VALUE 0x41475231u

// ============================================================================
// Global
// ============================================================================
#define AGR_ID_OFFSET                     0x000u
#define AGR_CONFIG_OFFSET                 0x004u
#define AGR_IRQ_STATUS_OFFSET             0x008u
#define AGR_IRQ_ENABLE_OFFSET             0x00Cu
#define AGR_PORT_STATUS_OFFSET            0x010u
#define AGR_RX_DROPPED_OFFSET             0x014u

#define AGR_CONFIG_NUM_PORTS_SHIFT        0u
#define AGR_CONFIG_NUM_PORTS_MASK         0x0000000Fu
#define AGR_CONFIG_MAX_VLAN_SHIFT         4u
#define AGR_CONFIG_MAX_VLAN_MASK          0x00000030u
#define AGR_CONFIG_TSQ_DEPTH_SHIFT        8u
#define AGR_CONFIG_TSQ_DEPTH_MASK         0x00007F00u

// interrupt causes, IRQ_ENABLE has the same layout
#define AGR_IRQ_STATUS_COMMIT_DROP_SHIFT    0u
#define AGR_IRQ_STATUS_COMMIT_DROP_MASK     0x00000001u
#define AGR_IRQ_STATUS_ORIGIN_NONZERO_SHIFT 1u
#define AGR_IRQ_STATUS_ORIGIN_NONZERO_MASK  0x00000002u
#define AGR_IRQ_STATUS_STEP_DONE_SHIFT      2u
#define AGR_IRQ_STATUS_STEP_DONE_MASK       0x00000004u
#define AGR_IRQ_STATUS_TSQ_PUSH_SHIFT       3u
#define AGR_IRQ_STATUS_TSQ_PUSH_MASK        0x00000008u
#define AGR_IRQ_STATUS_TSQ_DROP_SHIFT       4u
#define AGR_IRQ_STATUS_TSQ_DROP_MASK        0x00000010u
#define AGR_IRQ_STATUS_STROBE_DISARM_SHIFT  5u
#define AGR_IRQ_STATUS_STROBE_DISARM_MASK   0x00000020u
#define AGR_IRQ_STATUS_LOCK_LOST_SHIFT      6u
#define AGR_IRQ_STATUS_LOCK_LOST_MASK       0x00000040u
#define AGR_IRQ_STATUS_PPS_SHIFT            7u
#define AGR_IRQ_STATUS_PPS_MASK             0x00000080u
#define AGR_IRQ_STATUS_EVENT_SHIFT          8u
#define AGR_IRQ_STATUS_EVENT_MASK           0x00000100u


// one bit per port in each field
#define AGR_PORT_STATUS_RX_READY_SHIFT    0u
#define AGR_PORT_STATUS_RX_READY_MASK     0x000000FFu
#define AGR_PORT_STATUS_RX_LOCKED_SHIFT   8u
#define AGR_PORT_STATUS_RX_LOCKED_MASK    0x0000FF00u
#define AGR_PORT_STATUS_RX_VALID_SHIFT    16u
#define AGR_PORT_STATUS_RX_VALID_MASK     0x00FF0000u

#define AGR_RX_DROPPED_PORT_SHIFT         0u
#define AGR_RX_DROPPED_PORT_MASK          0x000000FFu

// ============================================================================
// Settings shadow and commit
// ============================================================================
#define AGR_SET_PORT_OFFSET               0x020u
#define AGR_SET_TX_LATENCY_OFFSET         0x024u
#define AGR_SET_RX_LATENCY_OFFSET         0x028u
#define AGR_SET_ASYMMETRY_OFFSET          0x02Cu
#define AGR_SET_TX_ACTIONS_OFFSET         0x030u
#define AGR_SET_RX_ACTIONS_OFFSET         0x034u
#define AGR_SET_COMMIT_OFFSET             0x038u

#define AGR_SET_PORT_PORT_SHIFT           0u
#define AGR_SET_PORT_PORT_MASK            0x00000007u
#define AGR_SET_TX_LATENCY_LATENCY_SHIFT  0u
#define AGR_SET_TX_LATENCY_LATENCY_MASK   0x00FFFFFFu
#define AGR_SET_RX_LATENCY_LATENCY_SHIFT  0u
#define AGR_SET_RX_LATENCY_LATENCY_MASK   0x00FFFFFFu
#define AGR_SET_ASYMMETRY_ASYMMETRY_SHIFT 0u
#define AGR_SET_ASYMMETRY_ASYMMETRY_MASK  0x0FFFFFFFu

// one action per messageType (Sync, Delay_Req, Pdelay_Req, Pdelay_Resp)
#define AGR_SET_TX_ACTIONS_TYPE0_SHIFT       0u
#define AGR_SET_TX_ACTIONS_TYPE0_MASK        0x0000000Fu
#define AGR_SET_TX_ACTIONS_TYPE1_SHIFT       4u
#define AGR_SET_TX_ACTIONS_TYPE1_MASK        0x000000F0u
#define AGR_SET_TX_ACTIONS_TYPE2_SHIFT       8u
#define AGR_SET_TX_ACTIONS_TYPE2_MASK        0x00000F00u
#define AGR_SET_TX_ACTIONS_TYPE3_SHIFT       12u
#define AGR_SET_TX_ACTIONS_TYPE3_MASK        0x0000F000u
#define AGR_SET_RX_ACTIONS_TYPE0_SHIFT       0u
#define AGR_SET_RX_ACTIONS_TYPE0_MASK        0x0000000Fu
#define AGR_SET_RX_ACTIONS_TYPE1_SHIFT       4u
#define AGR_SET_RX_ACTIONS_TYPE1_MASK        0x000000F0u
#define AGR_SET_RX_ACTIONS_TYPE2_SHIFT       8u
#define AGR_SET_RX_ACTIONS_TYPE2_MASK        0x00000F00u
#define AGR_SET_RX_ACTIONS_TYPE3_SHIFT       12u
#define AGR_SET_RX_ACTIONS_TYPE3_MASK        0x0000F000u

// write 1 to commit, reads 1 while the commit runs
#define AGR_SET_COMMIT_GO_BUSY_SHIFT      0u
#define AGR_SET_COMMIT_GO_BUSY_MASK       0x00000001u

// action code of one messageType
#define AGR_ACTION_ASYM                   0x1u
#define AGR_ACTION_PASS                   0x0u
#define AGR_ACTION_SUBTRACT               0x2u
#define AGR_ACTION_ADD                    0x4u
#define AGR_ACTION_INSERT                 0x6u
#define AGR_ACTION_QUEUE                  0x8u
#define AGR_ACTION(type, code)            ((uint32_t)(code) << (4u * (type)))

// ============================================================================
// PHC
// ============================================================================
#define AGR_PHC_CMD_OFFSET                0x100u
#define AGR_PHC_STATUS_OFFSET             0x104u
#define AGR_PHC_INCR_FRAC_OFFSET          0x108u
#define AGR_PHC_INCR_NS_OFFSET            0x10Cu
#define AGR_PHC_SEC_HI_OFFSET             0x110u
#define AGR_PHC_SEC_LO_OFFSET             0x114u
#define AGR_PHC_NSEC_OFFSET               0x118u
#define AGR_PHC_RES_HI_OFFSET             0x11Cu
#define AGR_PHC_RES_LO_OFFSET             0x120u
#define AGR_PHC_SLEW_TOTAL_OFFSET         0x124u
#define AGR_PHC_SLEW_RATE_OFFSET          0x128u

#define AGR_PHC_CMD_CAPTURE_SHIFT         0u
#define AGR_PHC_CMD_CAPTURE_MASK          0x00000001u
#define AGR_PHC_CMD_LOAD_SHIFT            1u
#define AGR_PHC_CMD_LOAD_MASK             0x00000002u
#define AGR_PHC_CMD_STEP_SHIFT            2u
#define AGR_PHC_CMD_STEP_MASK             0x00000004u
#define AGR_PHC_CMD_SLEW_SHIFT            3u
#define AGR_PHC_CMD_SLEW_MASK             0x00000008u
#define AGR_PHC_STATUS_PENDING_SHIFT      0u
#define AGR_PHC_STATUS_PENDING_MASK       0x00000001u
#define AGR_PHC_STATUS_SLEW_ACTIVE_SHIFT  1u
#define AGR_PHC_STATUS_SLEW_ACTIVE_MASK   0x00000002u
#define AGR_PHC_STATUS_EPOCH_SHIFT        4u
#define AGR_PHC_STATUS_EPOCH_MASK         0x00000030u
#define AGR_PHC_INCR_NS_NS_SHIFT          0u
#define AGR_PHC_INCR_NS_NS_MASK           0x00000003u
#define AGR_PHC_SEC_HI_SEC_SHIFT          0u
#define AGR_PHC_SEC_HI_SEC_MASK           0x0000FFFFu
#define AGR_PHC_NSEC_NSEC_SHIFT           0u
#define AGR_PHC_NSEC_NSEC_MASK            0x3FFFFFFFu
#define AGR_PHC_SLEW_RATE_RATE_SHIFT      0u
#define AGR_PHC_SLEW_RATE_RATE_MASK       0x7FFFFFFFu

// ============================================================================
// Time followers
// ============================================================================
#define AGR_TF_GAIN_OFFSET                0x140u
#define AGR_TF_LOCK_BOUND_OFFSET          0x144u
#define AGR_TF_LOCK_COUNT_OFFSET          0x148u

#define AGR_TF_GAIN_KP_SHIFT_SHIFT        0u
#define AGR_TF_GAIN_KP_SHIFT_MASK         0x0000001Fu
#define AGR_TF_GAIN_KI_SHIFT_SHIFT        8u
#define AGR_TF_GAIN_KI_SHIFT_MASK         0x00001F00u
#define AGR_TF_LOCK_BOUND_BOUND_SHIFT     0u
#define AGR_TF_LOCK_BOUND_BOUND_MASK      0x0000FFFFu
#define AGR_TF_LOCK_COUNT_COUNT_SHIFT     0u
#define AGR_TF_LOCK_COUNT_COUNT_MASK      0x0000FFFFu

// ============================================================================
// Timestamp queue
// ============================================================================
#define AGR_TSQ_STATUS_OFFSET             0x180u
#define AGR_TSQ_TAG_OFFSET                0x184u
#define AGR_TSQ_TIME_OFFSET               0x188u
#define AGR_TSQ_DROPS_OFFSET              0x18Cu

#define AGR_TSQ_STATUS_COUNT_SHIFT        0u
#define AGR_TSQ_STATUS_COUNT_MASK         0x0000007Fu
#define AGR_TSQ_TAG_SEQ_ID_SHIFT          0u
#define AGR_TSQ_TAG_SEQ_ID_MASK           0x0000FFFFu
#define AGR_TSQ_TAG_DOMAIN_SHIFT          16u
#define AGR_TSQ_TAG_DOMAIN_MASK           0x00FF0000u
#define AGR_TSQ_TAG_TYPE_SHIFT            24u
#define AGR_TSQ_TAG_TYPE_MASK             0x03000000u
#define AGR_TSQ_TAG_DIR_SHIFT             26u
#define AGR_TSQ_TAG_DIR_MASK              0x04000000u
#define AGR_TSQ_TAG_PORT_SHIFT            27u
#define AGR_TSQ_TAG_PORT_MASK             0x38000000u
#define AGR_TSQ_TAG_KIND_SHIFT            30u
#define AGR_TSQ_TAG_KIND_MASK             0x40000000u
#define AGR_TSQ_TAG_STEP_SHIFT            31u
#define AGR_TSQ_TAG_STEP_MASK             0x80000000u
#define AGR_TSQ_TIME_NSEC_SHIFT           0u
#define AGR_TSQ_TIME_NSEC_MASK            0x3FFFFFFFu
#define AGR_TSQ_TIME_SEC_SHIFT            30u
#define AGR_TSQ_TIME_SEC_MASK             0xC0000000u

// ============================================================================
// Events
// ============================================================================
#define AGR_PPS_WIDTH_OFFSET              0x1C0u
#define AGR_STROBE_SEC_OFFSET             0x1C4u
#define AGR_STROBE_NSEC_OFFSET            0x1C8u
#define AGR_STROBE_PERIOD_OFFSET          0x1CCu
#define AGR_STROBE_CTRL_OFFSET            0x1D0u
#define AGR_EVENT_CTRL_OFFSET             0x1D4u

#define AGR_PPS_WIDTH_WIDTH_SHIFT         0u
#define AGR_PPS_WIDTH_WIDTH_MASK          0x0000FFFFu
#define AGR_STROBE_SEC_SEC_SHIFT          0u
#define AGR_STROBE_SEC_SEC_MASK           0xFFFFFFFFu
#define AGR_STROBE_NSEC_NSEC_SHIFT        0u
#define AGR_STROBE_NSEC_NSEC_MASK         0x3FFFFFFFu
#define AGR_STROBE_PERIOD_PERIOD_SHIFT    0u
#define AGR_STROBE_PERIOD_PERIOD_MASK     0x3FFFFFFFu
#define AGR_STROBE_CTRL_ARM_SHIFT         0u
#define AGR_STROBE_CTRL_ARM_MASK          0x00000001u
#define AGR_EVENT_CTRL_EVENT0_EN_SHIFT    0u
#define AGR_EVENT_CTRL_EVENT0_EN_MASK     0x00000001u
#define AGR_EVENT_CTRL_EVENT1_EN_SHIFT    1u
#define AGR_EVENT_CTRL_EVENT1_EN_MASK     0x00000002u
#define AGR_EVENT_CTRL_EVENT0_FALL_SHIFT  2u
#define AGR_EVENT_CTRL_EVENT0_FALL_MASK   0x00000004u
#define AGR_EVENT_CTRL_EVENT1_FALL_SHIFT  3u
#define AGR_EVENT_CTRL_EVENT1_FALL_MASK   0x00000008u

// shortest strobe period in nanoseconds; 0 gives a single pulse
#define AGR_STROBE_PERIOD_SHORTEST        32u

// ============================================================================
// Per-port counters
// ============================================================================
#define AGR_CNT_EDITED_OFFSET(p)          (0x400u + 16u * (uint32_t)(p))
#define AGR_CNT_SKIPPED_OFFSET(p)         (0x404u + 16u * (uint32_t)(p))
#define AGR_CNT_ERRORED_OFFSET(p)         (0x408u + 16u * (uint32_t)(p))

#endif
