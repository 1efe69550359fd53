/* ============================================================================
 * sx_regs.h : Sardonyx-FEC register offsets and fields
 * ============================================================================ */
#ifndef SX_REGS_H
#define SX_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Offsets
 * ---------------------------------------------------------------------------- */

#define SX_REG_ID            0x000u
#define SX_REG_CONFIG        0x004u
#define SX_REG_CTRL          0x008u
#define SX_REG_LOF_FRAMES    0x00Cu
#define SX_REG_STATUS        0x010u
#define SX_REG_ALARM         0x014u
#define SX_REG_CNT_H_ONES    0x020u
#define SX_REG_CNT_H_ZEROS   0x024u
#define SX_REG_CNT_S_ONES    0x028u
#define SX_REG_CNT_S_ZEROS   0x02Cu
#define SX_REG_CNT_H_UNCORR  0x030u
#define SX_REG_CNT_S_UNCORR  0x034u
#define SX_REG_CNT_DROPPED   0x038u
#define SX_REG_CNT_SKIPPED   0x03Cu
#define SX_REG_CNT_FLUSHED   0x040u
#define SX_REG_CNT_DECODED   0x044u
#define SX_REG_CNT_TX_LATE   0x048u

/* ----------------------------------------------------------------------------
 * Reset values
 * ---------------------------------------------------------------------------- */

#define SX_ID_VALUE          0x53584643u
#define SX_CTRL_RESET        0x00000001u
#define SX_LOF_FRAMES_RESET  0x00000A09u
#define SX_STATUS_RESET      0x00000001u
#define SX_CNT_MAX           0xFFFFFFFFu

/* ----------------------------------------------------------------------------
 * CONFIG
 * ---------------------------------------------------------------------------- */

#define SX_CONFIG_ITERATIONS_SHIFT   0u
#define SX_CONFIG_ITERATIONS_MASK    0x0000000Fu
#define SX_CONFIG_DEC_ENGINES_SHIFT  4u
#define SX_CONFIG_DEC_ENGINES_MASK   0x000000F0u

/* ----------------------------------------------------------------------------
 * CTRL
 * ---------------------------------------------------------------------------- */

#define SX_CTRL_TX_FEC_EN    (1u << 0)
#define SX_CTRL_RX_BYPASS    (1u << 1)

/* ----------------------------------------------------------------------------
 * LOF_FRAMES
 * ---------------------------------------------------------------------------- */

#define SX_LOF_FRAMES_MASK   0x0000FFFFu

/* ----------------------------------------------------------------------------
 * STATUS
 * ---------------------------------------------------------------------------- */

#define SX_STATUS_OOF        (1u << 0)
#define SX_STATUS_LOF        (1u << 1)
#define SX_STATUS_MFAS_LOCK  (1u << 2)
#define SX_STATUS_TX_FRAMED  (1u << 3)

/* ----------------------------------------------------------------------------
 * ALARM (write one to clear)
 * ---------------------------------------------------------------------------- */

#define SX_ALARM_OOF         (1u << 0)
#define SX_ALARM_LOF         (1u << 1)
#define SX_ALARM_LOM         (1u << 2)
#define SX_ALARM_SLIP        (1u << 3)
#define SX_ALARM_FLUSH       (1u << 4)
#define SX_ALARM_TX_SOF      (1u << 5)
#define SX_ALARM_DROP        (1u << 6)
#define SX_ALARM_SKIP        (1u << 7)
#define SX_ALARM_UNCORR      (1u << 8)
#define SX_ALARM_TX_LATE     (1u << 9)
#define SX_ALARM_ALL         0x000003FFu

/* ----------------------------------------------------------------------------
 * Access
 * ---------------------------------------------------------------------------- */

/* Counters are cleared by writing any value to their offset. */
static inline uint32_t sx_reg_read(volatile const uint32_t *base, uint32_t offset)
{
    return base[offset / 4u];
}

static inline void sx_reg_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
    base[offset / 4u] = value;
}

#endif
