/* ============================================================================
 * sx_lif_model_int.h : line interface model internals
 * ============================================================================ */
#ifndef SX_LIF_MODEL_INT_H
#define SX_LIF_MODEL_INT_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Lane format
 * ---------------------------------------------------------------------------- */
#define LIF_LANES        4
#define LIF_FRAME_WORDS  510
#define LIF_MARKER_WORDS 2040
#define LIF_FAS_BITS     48
#define LIF_FAS          0xF6F6F6282828ull
#define LIF_FAS_TOL      3
#define LIF_LOSS_MISSES  5
#define LIF_FILL_LANE    0xFFFFFFFFFFFFFFFFull

#define LIF_STREAMS      2
#define LIF_RING_FRAMES  256
#define LIF_ENTRY_RING   65536

enum { LIF_HUNT = 0, LIF_CONFIRM = 1, LIF_LOCK = 2 };

typedef struct {
    long long ord;
    int mfas;
    int scr;
    int fas_err;
    int mfas_err;
    uint32_t data[LIF_FRAME_WORDS][8];
    uint32_t err[LIF_FRAME_WORDS][8];
} lif_frame;

typedef struct {
    long long count;
    lif_frame ring[LIF_RING_FRAMES];
} lif_history;

typedef struct {
    uint64_t rng;
    int mfas;
    int position;
    int fas_errors;
    uint32_t frame[LIF_FRAME_WORDS][8];
} lif_source;

typedef struct {
    uint64_t lane[LIF_LANES];
    long long meta;
} lif_entry;

typedef struct {
    int state;
    int count;
    int misses;
    int scr_en;
    int stream;
    int to_channel;
    int lock_losses;
    long long lost;
    lif_frame *frame;
    uint32_t sent[LIF_FRAME_WORDS][8];
    long long head;
    long long tail;
    lif_entry ring[LIF_ENTRY_RING];
} lif_tx;

extern uint32_t lif_scr[LIF_FRAME_WORDS][8];
extern lif_history lif_hist[LIF_STREAMS];

uint64_t lif_splitmix(uint64_t *state);
int lif_get_bit(const uint32_t *word, int index);
void lif_flip_bit(uint32_t *word, int index);
uint64_t lif_get64(const uint32_t *word, int hi);
void lif_lane_bit(int mfas, int lane, int lane_word, int t, int *word, int *index);
lif_frame *lif_frame_at(int stream, long long frame);
void lif_gen_frame(void);

void lif_chan_init(uint64_t seed);
void lif_chan_append(const uint64_t *lanes, long long meta);

#endif
