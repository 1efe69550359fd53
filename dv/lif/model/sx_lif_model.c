/* ============================================================================
 * sx_lif_model.c : lane format, transmit model and receive expectations
 * ============================================================================ */
#include <stdlib.h>
#include <string.h>

#include "sx_lif_model.h"
#include "sx_lif_model_int.h"

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */
uint32_t lif_scr[LIF_FRAME_WORDS][8];
lif_history lif_hist[LIF_STREAMS];

static lif_source sources[LIF_STREAMS];
static lif_tx tx0;
static lif_tx gen;
#define LIF_EMULATIONS 64
static long long emul_frame[LIF_EMULATIONS];
static int emul_lane[LIF_EMULATIONS];
static long long emul_bit[LIF_EMULATIONS];
static int emul_count;
#define LIF_CORRUPTIONS 64
static long long corrupt_frame[LIF_CORRUPTIONS];
static int corrupt_bits[LIF_CORRUPTIONS];
static int corrupt_count;

/* ----------------------------------------------------------------------------
 * Random numbers
 * ---------------------------------------------------------------------------- */
uint64_t lif_splitmix(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

/* ----------------------------------------------------------------------------
 * Bits of a 256-bit word, bit 255 in element 7
 * ---------------------------------------------------------------------------- */
int lif_get_bit(const uint32_t *word, int index)
{
    return (word[index >> 5] >> (index & 31)) & 1;
}

void lif_flip_bit(uint32_t *word, int index)
{
    word[index >> 5] ^= 1u << (index & 31);
}

/* Bits hi down to hi - 63 as a lane word, hi a multiple of 64 less one */
uint64_t lif_get64(const uint32_t *word, int hi)
{
    int lo = hi - 63;
    return ((uint64_t)word[(lo >> 5) + 1] << 32) | word[lo >> 5];
}

static void put64(uint32_t *word, int hi, uint64_t value)
{
    int lo = hi - 63;
    word[lo >> 5] = (uint32_t)value;
    word[(lo >> 5) + 1] = (uint32_t)(value >> 32);
}

static int popcount64(uint64_t value)
{
    return __builtin_popcountll(value);
}

/* FAS bits 255:208 of a word */
static uint64_t word_fas(const uint32_t *word)
{
    return lif_get64(word, 255) >> 16;
}

static int word_mfas(const uint32_t *word)
{
    return (int)((lif_get64(word, 255) >> 8) & 0xFF);
}

/* ----------------------------------------------------------------------------
 * Frame scrambler, x^16 + x^12 + x^3 + x + 1
 * ---------------------------------------------------------------------------- */
/* The register restarts at all ones on the first MFAS bit, so frame bit
 * positions 0 to 47 (the FAS) carry a zero mask. */
static void scr_build(void)
{
    unsigned state = 0xFFFF;
    memset(lif_scr, 0, sizeof(lif_scr));
    for (int position = LIF_FAS_BITS; position < LIF_FRAME_WORDS * 256; position++) {
        int word = position / 256;
        int index = 255 - position % 256;
        unsigned out = (state >> 15) & 1;
        unsigned feedback = ((state >> 15) ^ (state >> 11) ^ (state >> 2) ^ state) & 1;
        if (out) lif_flip_bit(lif_scr[word], index);
        state = ((state << 1) | feedback) & 0xFFFF;
    }
}

void lif_m_scr_word(int word, svBitVecVal *mask)
{
    memcpy(mask, lif_scr[word], 32);
}

/* ----------------------------------------------------------------------------
 * Frame history
 * ---------------------------------------------------------------------------- */
lif_frame *lif_frame_at(int stream, long long frame)
{
    lif_frame *slot;
    if (frame < 0) return NULL;
    slot = &lif_hist[stream].ring[frame % LIF_RING_FRAMES];
    return slot->ord == frame ? slot : NULL;
}

static lif_frame *frame_open(int stream, int mfas, int scr)
{
    lif_history *hist = &lif_hist[stream];
    long long ord = hist->count++;
    lif_frame *slot = &hist->ring[ord % LIF_RING_FRAMES];
    memset(slot->err, 0, sizeof(slot->err));
    slot->ord = ord;
    slot->mfas = mfas;
    slot->scr = scr;
    slot->fas_err = 0;
    slot->mfas_err = 0;
    return slot;
}

/* ----------------------------------------------------------------------------
 * OTU sources
 * ---------------------------------------------------------------------------- */
static void source_frame(lif_source *src)
{
    for (int word = 0; word < LIF_FRAME_WORDS; word++)
        for (int part = 0; part < 8; part++)
            src->frame[word][part] = (uint32_t)lif_splitmix(&src->rng);
    put64(src->frame[0], 255,
          (LIF_FAS << 16) | ((uint64_t)src->mfas << 8) | (lif_get64(src->frame[0], 255) & 0xFF));
    if (src->fas_errors > 0) {
        src->frame[0][7] ^= 0x00FF0000u;
        src->fas_errors--;
    }
    src->mfas = (src->mfas + 1) & 0xFF;
    src->position = 0;
}

void lif_m_src_word(int source, svBitVecVal *data)
{
    lif_source *src = &sources[source];
    if (src->position == LIF_FRAME_WORDS) source_frame(src);
    memcpy(data, src->frame[src->position], 32);
    src->position++;
}

int lif_m_src_mfas(int source)
{
    return sources[source].mfas;
}

/* The next frames of a source carry eight FAS bits inverted */
void lif_m_src_fas_error(int source, int frames)
{
    sources[source].fas_errors = frames;
}

/* ----------------------------------------------------------------------------
 * Dealing
 * ---------------------------------------------------------------------------- */
/* Lane word h of logical lane L's block q in the frame with MFAS m: block
 * b = 4q + ((L - m) mod 4), word b / 2, bits 127:64 of the block for h = 0. */
static uint64_t deal_lane_word(uint32_t (*frame)[8], int mfas, int lane, int lane_word)
{
    int q = lane_word / 2;
    int half = lane_word % 2;
    int block = 4 * q + ((lane - mfas) & 3);
    int hi = (block & 1 ? 127 : 255) - 64 * half;
    return lif_get64(frame[block / 2], hi);
}

/* OTU word and bit of bit t (0 sent first) of lane word w of logical lane L */
void lif_lane_bit(int mfas, int lane, int lane_word, int t, int *word, int *index)
{
    int q = lane_word / 2;
    int half = lane_word % 2;
    int block = 4 * q + ((lane - mfas) & 3);
    *word = block / 2;
    *index = (block & 1 ? 127 : 255) - 64 * half - t;
}

/* ----------------------------------------------------------------------------
 * Transmit model
 * ---------------------------------------------------------------------------- */
static void tx_queue(lif_tx *tx, const uint64_t *lanes, long long meta)
{
    lif_entry *entry;
    if (tx->to_channel) {
        lif_chan_append(lanes, meta);
        return;
    }
    if (tx->tail - tx->head >= LIF_ENTRY_RING) {
        tx->head++;
        tx->lost++;
    }
    entry = &tx->ring[tx->tail % LIF_ENTRY_RING];
    memcpy(entry->lane, lanes, sizeof(entry->lane));
    entry->meta = meta;
    tx->tail++;
}

static void tx_fill(lif_tx *tx, long long meta)
{
    uint64_t lanes[LIF_LANES];
    for (int lane = 0; lane < LIF_LANES; lane++) lanes[lane] = LIF_FILL_LANE;
    tx_queue(tx, lanes, meta);
}

/* Entries of words 2q and 2q + 1 once both are known */
static void tx_deal_pair(lif_tx *tx, int first)
{
    uint64_t lanes[LIF_LANES];
    for (int half = 0; half < 2; half++) {
        for (int lane = 0; lane < LIF_LANES; lane++)
            lanes[lane] = deal_lane_word(tx->sent, tx->frame->mfas, lane, first + half);
        tx_queue(tx, lanes, tx->frame->ord * LIF_FRAME_WORDS + first + half);
    }
}

static void tx_send(lif_tx *tx, const uint32_t *data, int scr_en)
{
    int word = tx->count;
    if (word == 0) tx->frame = frame_open(tx->stream, word_mfas(data), scr_en);
    memcpy(tx->frame->data[word], data, 32);
    for (int part = 0; part < 8; part++)
        tx->sent[word][part] = data[part] ^ (tx->frame->scr ? lif_scr[word][part] : 0);
    if (word % 2 == 1) tx_deal_pair(tx, word - 1);
}

static void tx_word(lif_tx *tx, const uint32_t *data, int scr_en)
{
    int distance = popcount64(word_fas(data) ^ LIF_FAS);

    if (tx->state == LIF_HUNT) {
        if (distance == 0) {
            tx->state = LIF_CONFIRM;
            tx->count = 0;
        }
        tx_fill(tx, -1);
        return;
    }

    tx->count = (tx->count + 1) % LIF_FRAME_WORDS;
    if (tx->count == 0) {
        if (tx->state == LIF_CONFIRM) {
            if (distance <= LIF_FAS_TOL) {
                tx->state = LIF_LOCK;
                tx->misses = 0;
            } else {
                tx->state = distance == 0 ? LIF_CONFIRM : LIF_HUNT;
                tx_fill(tx, -1);
                return;
            }
        } else {
            tx->misses = distance <= LIF_FAS_TOL ? 0 : tx->misses + 1;
            if (tx->misses >= LIF_LOSS_MISSES) {
                /* Whether the word that ends the lock is sent is left open */
                tx->state = LIF_HUNT;
                tx->lock_losses++;
                tx_fill(tx, -2);
                return;
            }
        }
    }

    if (tx->state == LIF_LOCK) tx_send(tx, data, scr_en);
    else tx_fill(tx, -1);
}

void lif_m_tx_push(const svBitVecVal *data, int scr_en)
{
    tx_word(&tx0, data, scr_en);
}

int lif_m_tx_entries(void)
{
    return (int)(tx0.tail - tx0.head);
}

int lif_m_tx_entry(int index, long long *lane0, long long *lane1, long long *lane2,
                   long long *lane3, long long *meta)
{
    lif_entry *entry;
    if (index < 0 || tx0.head + index >= tx0.tail) return 0;
    entry = &tx0.ring[(tx0.head + index) % LIF_ENTRY_RING];
    *lane0 = (long long)entry->lane[0];
    *lane1 = (long long)entry->lane[1];
    *lane2 = (long long)entry->lane[2];
    *lane3 = (long long)entry->lane[3];
    *meta = entry->meta;
    return 1;
}

void lif_m_tx_drop(int count)
{
    tx0.head += count;
    if (tx0.head > tx0.tail) tx0.head = tx0.tail;
}

/* The core reset restarts the frame lock and empties the FIFO */
void lif_m_tx_reset(void)
{
    tx0.state = LIF_HUNT;
    tx0.count = 0;
    tx0.misses = 0;
    tx0.head = tx0.tail;
}

long long lif_m_tx_total(void)
{
    return tx0.tail;
}

int lif_m_tx_state(void)
{
    return tx0.state;
}

/* Word of the frame that the transmit model took last */
int lif_m_tx_word(void)
{
    return tx0.count;
}

int lif_m_tx_lock_losses(void)
{
    return tx0.lock_losses;
}

/* ----------------------------------------------------------------------------
 * Lane generator
 * ---------------------------------------------------------------------------- */
/* Write the FAS into the lanes of generated frames so that a lane carries it
 * after scrambling from a lane bit position counted from the start of frame
 * f on that lane. The position may fall in the frames before or after f. */
static void gen_emulate(long long ord, uint32_t (*frame)[8], int mfas, int scr)
{
    const long long frame_bits = 64LL * LIF_FRAME_WORDS;
    int word;
    int index;
    for (int entry = 0; entry < emul_count; entry++) {
        long long start = emul_bit[entry] + (emul_frame[entry] - ord) * frame_bits;
        if (start + LIF_FAS_BITS <= 0 || start >= frame_bits) continue;
        for (int t = 0; t < LIF_FAS_BITS; t++) {
            long long position = start + t;
            int want = (int)((LIF_FAS >> (LIF_FAS_BITS - 1 - t)) & 1);
            if (position < 0 || position >= frame_bits) continue;
            lif_lane_bit(mfas, emul_lane[entry], (int)(position / 64), (int)(position % 64), &word,
                         &index);
            if (scr) want ^= lif_get_bit(lif_scr[word], index);
            if (lif_get_bit(frame[word], index) != want) lif_flip_bit(frame[word], index);
        }
    }
}

/* Marker of a generated frame with its first FAS bits inverted */
static void gen_corrupt(long long ord, uint32_t (*frame)[8])
{
    for (int entry = 0; entry < corrupt_count; entry++) {
        if (corrupt_frame[entry] != ord) continue;
        for (int t = 0; t < corrupt_bits[entry] && t < LIF_FAS_BITS; t++) lif_flip_bit(frame[0], 255 - t);
    }
}

void lif_gen_frame(void)
{
    lif_source *src = &sources[1];
    source_frame(src);
    gen_corrupt(lif_hist[1].count, src->frame);
    gen_emulate(lif_hist[1].count, src->frame, word_mfas(src->frame[0]), gen.scr_en);
    for (int word = 0; word < LIF_FRAME_WORDS; word++) {
        gen.count = word;
        tx_send(&gen, src->frame[word], gen.scr_en);
    }
}

void lif_m_gen_emulate(long long frame, int lane, int position)
{
    lif_m_gen_emulate_at(frame, lane, 64LL * position);
}

void lif_m_gen_emulate_at(long long frame, int lane, long long bit)
{
    if (emul_count == LIF_EMULATIONS) return;
    emul_frame[emul_count] = frame;
    emul_lane[emul_count] = lane;
    emul_bit[emul_count] = bit;
    emul_count++;
}

void lif_m_gen_corrupt(long long frame, int bits)
{
    if (corrupt_count == LIF_CORRUPTIONS) return;
    corrupt_frame[corrupt_count] = frame;
    corrupt_bits[corrupt_count] = bits;
    corrupt_count++;
}

void lif_m_gen_scramble(int enable)
{
    gen.scr_en = enable;
}

/* ----------------------------------------------------------------------------
 * Receive expectations
 * ---------------------------------------------------------------------------- */
/* Word w of frame f as the receive side must deliver it: the OTU word,
 * scrambled if the frame was, descrambled if asked, with the channel errors
 * that landed in it. */
int lif_m_rx_expect(int stream, long long frame, int word, int descramble, svBitVecVal *data)
{
    lif_frame *slot = lif_frame_at(stream, frame);
    if (slot == NULL || word < 0 || word >= LIF_FRAME_WORDS) return 0;
    for (int part = 0; part < 8; part++) {
        uint32_t mask = (slot->scr ? lif_scr[word][part] : 0) ^
                        (descramble ? lif_scr[word][part] : 0);
        data[part] = slot->data[word][part] ^ mask ^ slot->err[word][part];
    }
    return 1;
}

/* Word w of frame f as it entered the transmitter */
int lif_m_frame_word(int stream, long long frame, int word, svBitVecVal *data)
{
    lif_frame *slot = lif_frame_at(stream, frame);
    if (slot == NULL || word < 0 || word >= LIF_FRAME_WORDS) return 0;
    memcpy(data, slot->data[word], 32);
    return 1;
}

/* Frame whose word 0 is nearest to data */
long long lif_m_rx_identify(int stream, const svBitVecVal *data, int descramble, int *distance)
{
    uint32_t expected[8];
    long long best = -1;
    int best_distance = 257;
    for (int slot = 0; slot < LIF_RING_FRAMES; slot++) {
        lif_frame *frame = &lif_hist[stream].ring[slot];
        int count = 0;
        if (frame->ord < 0) continue;
        lif_m_rx_expect(stream, frame->ord, 0, descramble, expected);
        for (int part = 0; part < 8; part++) count += __builtin_popcount(expected[part] ^ data[part]);
        if (count < best_distance) {
            best_distance = count;
            best = frame->ord;
        }
    }
    *distance = best_distance;
    return best;
}

int lif_m_frame_mfas(int stream, long long frame)
{
    lif_frame *slot = lif_frame_at(stream, frame);
    return slot ? slot->mfas : -1;
}

int lif_m_frame_known(int stream, long long frame)
{
    return lif_frame_at(stream, frame) != NULL;
}

/* A marker is bad when its FAS has more than three errors or its MFAS any */
int lif_m_marker_bad(int stream, long long frame)
{
    lif_frame *slot = lif_frame_at(stream, frame);
    if (slot == NULL) return -1;
    return slot->fas_err > LIF_FAS_TOL || slot->mfas_err > 0;
}

long long lif_m_frames(int stream)
{
    return lif_hist[stream].count;
}

/* ----------------------------------------------------------------------------
 * Initialization
 * ---------------------------------------------------------------------------- */
void lif_m_init(long long seed)
{
    uint64_t state = (uint64_t)seed;
    scr_build();
    for (int stream = 0; stream < LIF_STREAMS; stream++) {
        lif_hist[stream].count = 0;
        for (int slot = 0; slot < LIF_RING_FRAMES; slot++) lif_hist[stream].ring[slot].ord = -1;
        sources[stream].rng = lif_splitmix(&state);
        sources[stream].mfas = (int)(lif_splitmix(&state) & 0xFF);
        sources[stream].position = LIF_FRAME_WORDS;
        sources[stream].fas_errors = 0;
    }
    memset(&tx0, 0, sizeof(tx0));
    tx0.state = LIF_HUNT;
    tx0.stream = 0;
    memset(&gen, 0, sizeof(gen));
    gen.state = LIF_LOCK;
    gen.stream = 1;
    gen.to_channel = 1;
    gen.scr_en = 1;
    emul_count = 0;
    corrupt_count = 0;
    lif_l_init();
    lif_chan_init(lif_splitmix(&state));
}
