/* ============================================================================
 * sx_lif_regs.h : line interface register offsets and fields
 * ============================================================================ */
#ifndef SX_LIF_REGS_H
#define SX_LIF_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Offsets
 * ---------------------------------------------------------------------------- */

#define SX_LIF_REG_ID                   0x000u
#define SX_LIF_REG_CTRL                 0x004u
#define SX_LIF_REG_STATUS               0x008u
#define SX_LIF_REG_LANE_MAP             0x00Cu
#define SX_LIF_REG_SKEW                 0x010u
#define SX_LIF_REG_ALARM                0x014u
#define SX_LIF_REG_CNT_ALIGN_LOSS       0x020u
#define SX_LIF_REG_CNT_BAD_MARKER0      0x030u
#define SX_LIF_REG_CNT_BAD_MARKER1      0x034u
#define SX_LIF_REG_CNT_BAD_MARKER2      0x038u
#define SX_LIF_REG_CNT_BAD_MARKER3      0x03Cu
#define SX_LIF_REG_CNT_SLIP0            0x040u
#define SX_LIF_REG_CNT_SLIP1            0x044u
#define SX_LIF_REG_CNT_SLIP2            0x048u
#define SX_LIF_REG_CNT_SLIP3            0x04Cu
#define SX_LIF_REG_CNT_TX_UNDERFLOW     0x050u
#define SX_LIF_REG_CNT_TX_OVERFLOW      0x054u

/* Per-lane counters of physical lane i */
#define SX_LIF_REG_CNT_BAD_MARKER(i)    (SX_LIF_REG_CNT_BAD_MARKER0 + 4u * (uint32_t)(i))
#define SX_LIF_REG_CNT_SLIP(i)          (SX_LIF_REG_CNT_SLIP0 + 4u * (uint32_t)(i))

/* ----------------------------------------------------------------------------
 * Reset values
 * ---------------------------------------------------------------------------- */

#define SX_LIF_LANES                    4u
#define SX_LIF_ID_VALUE                 0x53584C49u
#define SX_LIF_CTRL_RESET               0x00000003u
#define SX_LIF_STATUS_RESET             0x00000000u
#define SX_LIF_CNT_MAX                  0xFFFFFFFFu

/* ----------------------------------------------------------------------------
 * CTRL
 * ---------------------------------------------------------------------------- */

#define SX_LIF_CTRL_TX_SCR_EN           (1u << 0)
#define SX_LIF_CTRL_RX_DESCR_EN         (1u << 1)

/* ----------------------------------------------------------------------------
 * STATUS
 * ---------------------------------------------------------------------------- */

#define SX_LIF_STATUS_ALIGNED           (1u << 0)
#define SX_LIF_STATUS_RX_DATA           (1u << 1)
#define SX_LIF_STATUS_TX_LOCKED         (1u << 2)
#define SX_LIF_STATUS_TX_RUNNING        (1u << 3)
#define SX_LIF_STATUS_LANE_LOCKED_SHIFT 4u
#define SX_LIF_STATUS_LANE_LOCKED_MASK  0x000000F0u
#define SX_LIF_STATUS_LANE_ACTIVE_SHIFT 8u
#define SX_LIF_STATUS_LANE_ACTIVE_MASK  0x00000F00u
#define SX_LIF_STATUS_LANE_LOCKED(i)    (1u << (4u + (uint32_t)(i)))
#define SX_LIF_STATUS_LANE_ACTIVE(i)    (1u << (8u + (uint32_t)(i)))

/* ----------------------------------------------------------------------------
 * LANE_MAP (valid while LANE_LOCKED of the lane is set)
 * ---------------------------------------------------------------------------- */

#define SX_LIF_LANE_MAP_SHIFT(i)        (2u * (uint32_t)(i))
#define SX_LIF_LANE_MAP_FIELD           0x00000003u
#define SX_LIF_LANE_MAP_MASK            0x000000FFu

/* ----------------------------------------------------------------------------
 * SKEW (lane words, valid while ALIGNED)
 * ---------------------------------------------------------------------------- */

#define SX_LIF_SKEW_SHIFT(i)            (8u * (uint32_t)(i))
#define SX_LIF_SKEW_FIELD               0x0000007Fu
#define SX_LIF_SKEW_MASK                0x7F7F7F7Fu

/* ----------------------------------------------------------------------------
 * ALARM (write one to clear)
 * ---------------------------------------------------------------------------- */

#define SX_LIF_ALARM_LANE_LOSS(i)       (1u << (0u + (uint32_t)(i)))
#define SX_LIF_ALARM_LANE_INACTIVE(i)   (1u << (4u + (uint32_t)(i)))
#define SX_LIF_ALARM_LANE_SLIP(i)       (1u << (8u + (uint32_t)(i)))
#define SX_LIF_ALARM_RXQ_OVF(i)         (1u << (12u + (uint32_t)(i)))
#define SX_LIF_ALARM_LANE_LOSS_MASK     0x0000000Fu
#define SX_LIF_ALARM_LANE_INACTIVE_MASK 0x000000F0u
#define SX_LIF_ALARM_LANE_SLIP_MASK     0x00000F00u
#define SX_LIF_ALARM_RXQ_OVF_MASK       0x0000F000u
#define SX_LIF_ALARM_ALIGN_LOSS         (1u << 16)
#define SX_LIF_ALARM_DSK_OVF            (1u << 17)
#define SX_LIF_ALARM_DUP_LANE           (1u << 18)
#define SX_LIF_ALARM_FC_ERR             (1u << 19)
#define SX_LIF_ALARM_TX_LOCK_LOSS       (1u << 20)
#define SX_LIF_ALARM_TX_UNDERFLOW       (1u << 21)
#define SX_LIF_ALARM_TX_OVERFLOW        (1u << 22)
#define SX_LIF_ALARM_ALL                0x007FFFFFu

/* ----------------------------------------------------------------------------
 * Access
 * ---------------------------------------------------------------------------- */

/* Counters are cleared by writing any value to their offset. */
static inline uint32_t sx_lif_reg_read(volatile const uint32_t *base, uint32_t offset)
{
    return base[offset / 4u];
}

static inline void sx_lif_reg_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
    base[offset / 4u] = value;
}

#endif
