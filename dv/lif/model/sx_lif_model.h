/* ============================================================================
 * sx_lif_model.h : line interface reference model and lane channel
 * ============================================================================ */
#ifndef SX_LIF_MODEL_H
#define SX_LIF_MODEL_H

#include <stdint.h>

#ifdef SX_LIF_NO_SVDPI
typedef uint32_t svBitVecVal;
#else
#include "svdpi.h"
#endif

/* Words are 256 bits as svBitVecVal[8], element 7 holding bits 255:224.
 * Lane words are 64-bit integers, bit 63 sent first. */

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Streams
 * ----------------------------------------------------------------------------
 * Stream 0 is the transmit model, fed with the words the device takes on
 * tx_data. Stream 1 is the lane generator, which deals its own OTU source to
 * four lanes for the receive tests. Each stream keeps the frames it sends,
 * with the channel errors that landed in them, for the receive checks. */
void lif_m_init(long long seed);
void lif_m_scr_word(int word, svBitVecVal *mask);

/* OTU source: 0 drives tx_data, 1 feeds the lane generator */
void lif_m_src_word(int source, svBitVecVal *data);
void lif_m_src_fas_error(int source, int frames);
int lif_m_src_mfas(int source);
void lif_m_gen_emulate(long long frame, int lane, int position);
void lif_m_gen_emulate_at(long long frame, int lane, long long bit);
void lif_m_gen_corrupt(long long frame, int bits);
void lif_m_gen_scramble(int enable);

/* Transmit model. push returns the number of entries queued. Each entry
 * holds four lane words and its meta: frame ordinal * 510 + word, or -1 for
 * fill, or -2 where the specification leaves fill or data open. */
void lif_m_tx_push(const svBitVecVal *data, int scr_en);
int lif_m_tx_entries(void);
int lif_m_tx_entry(int index, long long *lane0, long long *lane1, long long *lane2,
                   long long *lane3, long long *meta);
void lif_m_tx_drop(int count);
void lif_m_tx_reset(void);
long long lif_m_tx_total(void);
int lif_m_tx_state(void);
int lif_m_tx_word(void);
int lif_m_tx_lock_losses(void);

/* Receive expectations */
int lif_m_frame_word(int stream, long long frame, int word, svBitVecVal *data);
int lif_m_rx_expect(int stream, long long frame, int word, int descramble, svBitVecVal *data);
long long lif_m_rx_identify(int stream, const svBitVecVal *data, int descramble, int *distance);
int lif_m_frame_mfas(int stream, long long frame);
int lif_m_frame_known(int stream, long long frame);
int lif_m_marker_bad(int stream, long long frame);
long long lif_m_frames(int stream);

/* ----------------------------------------------------------------------------
 * Channel
 * ----------------------------------------------------------------------------
 * Physical receive lane i carries logical lane map[i] of the chosen stream,
 * delayed by lag + skew lane words and offset bits. Pop k of lane i is the
 * word presented for its k-th lane clock edge, counted whether or not the
 * clock runs. */
void lif_c_config(int stream, int lag);
void lif_c_lane(int lane, int logical, int skew_words, int offset_bits);
void lif_c_map(int lane, int logical);
void lif_c_slip(int lane, int bits);
void lif_c_ber(double ber, int on);
long long lif_c_ber_from(void);
long long lif_c_ber_until(void);
long long lif_c_bit_errors(void);
void lif_c_push(long long lane0, long long lane1, long long lane2, long long lane3,
                long long meta);
long long lif_c_pop(int lane, long long k, double sample_time);
long long lif_c_position(int lane);
long long lif_c_delay(int lane);
double lif_c_word_time(int logical, long long word);
long long lif_c_marker_after(int lane, long long word);
long long lif_c_frame_base(long long frame);
long long lif_c_frame_of(int logical, long long word);
int lif_c_underrun(void);

/* ----------------------------------------------------------------------------
 * Lane lock
 * ----------------------------------------------------------------------------
 * Marker search and lock of each physical receive lane, fed with every lane
 * word its FIFO takes (k is the lane clock edge that samples it). Events are
 * kept in order per lane with the edge and sample time of their word. */
enum {
    LIF_L_CONFIRM = 0,    /* candidate taken, offset and MFAS of the hit */
    LIF_L_LOCK = 1,       /* candidate confirmed, expected MFAS */
    LIF_L_HUNT = 2,       /* back to hunt */
    LIF_L_HELD = 3,       /* hit in the word before a marker position */
    LIF_L_MARKER_HIT = 4, /* hit at another offset at a marker position */
    LIF_L_AFTER_HIT = 5,  /* hit in the word after a good marker, ignored */
    LIF_L_DISCARD = 6,    /* held hit dropped at a good marker */
    LIF_L_SLIP = 7,       /* slip, offset and MFAS of the new candidate */
    LIF_L_BAD = 8,        /* bad marker, counted */
    LIF_L_LOSS = 9,       /* lock left by a slip or five bad markers */
    LIF_L_RESTART = 10,   /* lock left by a reset or restart */
    LIF_L_KINDS = 11
};

void lif_l_init(void);
void lif_l_mask(int descramble);
void lif_l_restart(int lane);
void lif_l_word(int lane, long long k, long long word, double time);
int lif_l_state(int lane);
int lif_l_offset(int lane);
int lif_l_count(int lane);
long long lif_l_total(int lane, int kind);
long long lif_l_events(int lane);
int lif_l_event(int lane, long long index, int *kind, long long *k, int *offset, int *mfas,
                double *time);

#ifdef __cplusplus
}
#endif

#endif
