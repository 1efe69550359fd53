/* ============================================================================
 * sx_model_int.h : reference model internals shared between files
 * ============================================================================ */
#ifndef SX_MODEL_INT_H
#define SX_MODEL_INT_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Geometry
 * ---------------------------------------------------------------------------- */
#define SX_ROWS          512
#define SX_COLS          1024
#define SX_CODE_LEN      1020
#define SX_GF_ORDER      1023
#define SX_SF_WORDS      2040
#define SX_SF_HALVES     4080
#define SX_FRAME_WORDS   510
#define SX_OTU_HALVES    255
#define SX_INFO_HALVES   239
#define SX_WORD_ELEMS    8
#define SX_CODE_HOR      0
#define SX_CODE_SLP      1

/* Counter indices, register offset / 4 - 8 */
#define SX_CNT_H_ONES    0
#define SX_CNT_H_ZEROS   1
#define SX_CNT_S_ONES    2
#define SX_CNT_S_ZEROS   3
#define SX_CNT_H_UNCORR  4
#define SX_CNT_S_UNCORR  5
#define SX_CNT_DROPPED   6
#define SX_CNT_SKIPPED   7
#define SX_CNT_FLUSHED   8
#define SX_CNT_DECODED   9
#define SX_CNT_TX_LATE   10
#define SX_CNT_NUM       11

/* ALARM bits */
#define SX_ALM_OOF       0x001
#define SX_ALM_LOF       0x002
#define SX_ALM_LOM       0x004
#define SX_ALM_SLIP      0x008
#define SX_ALM_FLUSH     0x010
#define SX_ALM_TX_SOF    0x020
#define SX_ALM_DROP      0x040
#define SX_ALM_SKIP      0x080
#define SX_ALM_UNCORR    0x100
#define SX_ALM_TX_LATE   0x200

/* ----------------------------------------------------------------------------
 * Late-superframe limits, in edges
 * ---------------------------------------------------------------------------- */
#define SX_RX_DEADLINE    4736
#define SX_RX_FLUSH       4734
#define SX_RX_START_TAIL  160
#define SX_RX_START_LAT   4
#define SX_TX_LATE_SPAN   2643
#define SX_HALF_READS     512
#define SX_SCAN_CYCLES    48

/* Drain cycles of a half-iteration, entry k - 1 for DEC_ENGINES k */
#define SX_ENGINES_MAX      8
#define SX_HALF_DRAIN_TABLE {64, 64, 64, 64, 64, 66, 70, 76}

typedef struct {
    uint8_t bit[SX_ROWS][SX_COLS];
} sx_array_t;

typedef struct {
    uint64_t ones[2];
    uint64_t zeros[2];
    uint64_t uncorr[2];
} sx_dec_stats_t;

/* ----------------------------------------------------------------------------
 * Code primitives (sx_model_code.c)
 * ---------------------------------------------------------------------------- */
void sx_code_setup(void);

uint64_t sx_generator(int code);
uint32_t sx_contrib_pos(int code, int position);
uint32_t sx_contrib_col(int code, int column);
int sx_slope_row(int row, int column);
int sx_hor_row(int slope_row, int column);

int sx_decode(int code, uint32_t syn, int *fail, int columns[3]);

void sx_array_from_words(sx_array_t *array, const uint32_t words[][SX_WORD_ELEMS]);
void sx_array_to_words(const sx_array_t *array, uint32_t words[][SX_WORD_ELEMS]);
int sx_word_has_fec(int word);
void sx_syndromes(const sx_array_t *array, uint32_t *hor, uint32_t *slp);
void sx_encode(sx_array_t *array);
void sx_iterate(sx_array_t *array, int halves, int scan, sx_dec_stats_t *stats);

#endif
