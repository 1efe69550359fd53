/* ============================================================================
 * sx_model.h : transaction-level reference model, DPI-C entry points
 * ============================================================================ */
#ifndef SX_MODEL_H
#define SX_MODEL_H

#include <stdint.h>

/* The CLI links without Verilator, so it takes the one DPI type it needs
 * from here instead of svdpi.h. */
#ifdef SX_MODEL_NO_SVDPI
typedef uint32_t svBitVecVal;
#else
#include "svdpi.h"
#endif

/* Words are 256 bits as svBitVecVal[8]; element 7 holds bits 255:224, so bit
 * 255 (transmitted first) is bit 31 of element 7. */

#ifdef __cplusplus
extern "C" {
#endif

/* Model state. sx_m_limit returns a late-superframe limit by name (for
 * example "SX_RX_FLUSH"), and "SX_HALF" for the configured DEC_ENGINES. */
void sx_m_init(int iterations);
void sx_m_init_params(int iterations, int dec_engines);
void sx_m_reset(void);
int sx_m_limit(const char *name);

/* Seeded sources and channel. Every generator is a named stream with its own
 * 64-bit seed, so a test draws the same data whatever else it does. */
void sx_m_src_seed(long long seed);
void sx_m_src_word(svBitVecVal *data, int *sof);
void sx_m_bsc_seed(long long seed);
int sx_m_bsc_word(svBitVecVal *data, double ber);

/* Transmit path: framer and encoder. Push every valid sys_tx word with the
 * CTRL register value of that edge, pop line_tx words in order as soon as
 * they are known. pop returns 1 when a word was produced. */
void sx_m_tx_push(const svBitVecVal *data, int sof, int ctrl);
int sx_m_tx_pop(svBitVecVal *data);

/* Receive path: aligner and decoder. Push every valid line_rx word with the
 * CTRL and LOF_FRAMES values of that edge, pop sys_rx words in order. */
void sx_m_rx_push(const svBitVecVal *data, int ctrl, int lof_frames);
int sx_m_rx_pop(svBitVecVal *data, int *sof);

/* Timed entry points. Call sx_m_edge for every edge from the end of reset
 * on, before the pushes of that edge, with the CTRL value an access sampled
 * at that edge would read (writes completing at this edge not included).
 * The _at pushes and sx_m_core_decide take the edge of the last sx_m_edge.
 * CTRL is captured at the edges of the interface specification, lateness and
 * read-out deadlines follow from the edges. The untimed pushes above place
 * each word one edge after the previous one and take CTRL from the word that
 * opens a superframe. */
void sx_m_edge(long long edge, int ctrl);
void sx_m_tx_push_at(const svBitVecVal *data, int sof);
void sx_m_rx_push_at(const svBitVecVal *data, int lof_frames);
void sx_m_core_push_at(const svBitVecVal *data);
void sx_m_core_decide(int decode);

/* STATUS and sticky ALARM in their register layouts. Both status calls
 * return the same word. */
int sx_m_rx_status(void);
int sx_m_tx_status(void);
int sx_m_alarm(void);
void sx_m_alarm_clear(int mask);

/* Core only: one aligned superframe of 2,040 words in, decoded words out.
 * A decision of zero flushes the superframe. */
void sx_m_core_push(const svBitVecVal *data);
void sx_m_core_decode(int decode);
int sx_m_core_pop(svBitVecVal *data);

/* Counters, indexed by register address offset (0x020 to 0x048) / 4 - 8. */
long long sx_m_counter(int index);
void sx_m_counter_clear(int index);

/* Code primitives. row_bits holds bit J of the row (horizontal or slope
 * array) at element J / 32. Columns outside 0 to 1019 in sx_m_contrib give
 * the shortened positions 1020 to 1022 (columns 1020 to 1022 horizontal,
 * -1 to -3 slope). sx_m_generator writes the 33-bit generator. */
int sx_m_syndrome(int code, const svBitVecVal *row_bits, svBitVecVal *syn);
int sx_m_decode_word(int code, int syn, int *fail, int *pos0, int *pos1, int *pos2);
int sx_m_contrib(int code, int column);
int sx_m_generator(int code, svBitVecVal *poly);
int sx_m_slope_row(int row, int column);

#ifdef __cplusplus
}
#endif

#endif
