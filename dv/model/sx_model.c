/* ============================================================================
 * sx_model.c : DPI entry points, framers, aligner and generators
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sx_model.h"
#include "sx_model_int.h"

#define FAS_BYTES       6
#define FAS_BAD_BITS    6
#define FAS_BAD_FRAMES  5
#define MFAS_MISSES     5
#define SAT_MAX         0xffffffffull

static const uint8_t fas_pattern[FAS_BYTES] = {0xf6, 0xf6, 0xf6, 0x28, 0x28, 0x28};

/* ----------------------------------------------------------------------------
 * Word queues
 * ---------------------------------------------------------------------------- */
typedef struct {
    uint32_t data[SX_WORD_ELEMS];
    uint8_t  sof;
    uint8_t  final;
} entry_t;

typedef struct {
    entry_t  *items;
    long long head;
    long long tail;
    long long capacity;
} queue_t;

static entry_t *queue_at(queue_t *queue, long long index)
{
    return &queue->items[index % queue->capacity];
}

static long long queue_push(queue_t *queue, const uint32_t *data, int sof, int final)
{
    entry_t *entry;

    if (queue->tail - queue->head >= queue->capacity) {
        long long capacity = queue->capacity ? 2 * queue->capacity : 8192;
        entry_t *items = (entry_t *)malloc(sizeof(entry_t) * (size_t)capacity);
        long long index;

        if (!items)
            abort();
        for (index = queue->head; index < queue->tail; index++)
            items[index % capacity] = *queue_at(queue, index);
        free(queue->items);
        queue->items = items;
        queue->capacity = capacity;
    }
    entry = queue_at(queue, queue->tail);
    memcpy(entry->data, data, sizeof entry->data);
    entry->sof = (uint8_t)sof;
    entry->final = (uint8_t)final;
    return queue->tail++;
}

static int queue_pop(queue_t *queue, uint32_t *data, int *sof)
{
    entry_t *entry;

    if (queue->head == queue->tail)
        return 0;
    entry = queue_at(queue, queue->head);
    if (!entry->final)
        return 0;
    if (data)
        memcpy(data, entry->data, sizeof entry->data);
    if (sof)
        *sof = entry->sof;
    queue->head++;
    return 1;
}

static void queue_clear(queue_t *queue)
{
    queue->head = 0;
    queue->tail = 0;
}

/* ----------------------------------------------------------------------------
 * Model state
 * ---------------------------------------------------------------------------- */
typedef struct {
    int       started;
    int       frame_pos;
    int       mfas;
    int       sf_pos;
    int       fec_en;
    int       late;
    long long sf_first;
    long long fec_due;
    long long t119;
    long long edge;
    queue_t   out;
} tx_state_t;

typedef struct {
    uint32_t  prev[SX_WORD_ELEMS];
    long long words;
    int       oof;
    int       offset;
    int       frame_pos;
    int       bad_count;
    uint32_t  history[SX_FRAME_WORDS];
    int       lock;
    int       have_last;
    int       last_mfas;
    int       flywheel;
    int       misses;
    int       lof;
    long long oof_words;
    long long if_words;
    int       sf_active;
    int       sf_pos;
    int       sf_ok;
    int       sf_bypass;
    int       sf_flushed;
    long long sf_first;
    long long bypass_due;
    long long t0;
    long long t_last;
    long long edge;
    queue_t   out;
} rx_state_t;

typedef struct {
    int       count;
    int       flushed;
    long long sf_first;
    long long t0;
    long long t_last;
    long long edge;
    queue_t   out;
} core_state_t;

typedef struct {
    uint64_t state[4];
    long long count;
} rng_t;

static int           started;
static int           iterations = 4;
static int           dec_engines = 4;
static long long     edge_now;
static uint64_t      counters[SX_CNT_NUM];
static int           alarms;
static tx_state_t    tx;
static rx_state_t    rx;
static core_state_t  core;
static sx_array_t    work_array;
static uint32_t      work_words[SX_SF_WORDS][SX_WORD_ELEMS];
static rng_t         src_rng;
static rng_t         bsc_rng;

static void model_reset(void);

static void ensure_started(void)
{
    if (started)
        return;
    sx_code_setup();
    started = 1;
    model_reset();
}

static void count_add(int index, uint64_t amount)
{
    counters[index] += amount;
    if (counters[index] > SAT_MAX)
        counters[index] = SAT_MAX;
}

static void count_stats(const sx_dec_stats_t *stats)
{
    count_add(SX_CNT_H_ONES, stats->ones[SX_CODE_HOR]);
    count_add(SX_CNT_H_ZEROS, stats->zeros[SX_CODE_HOR]);
    count_add(SX_CNT_S_ONES, stats->ones[SX_CODE_SLP]);
    count_add(SX_CNT_S_ZEROS, stats->zeros[SX_CODE_SLP]);
    count_add(SX_CNT_H_UNCORR, stats->uncorr[SX_CODE_HOR]);
    count_add(SX_CNT_S_UNCORR, stats->uncorr[SX_CODE_SLP]);
    if (stats->uncorr[SX_CODE_HOR] || stats->uncorr[SX_CODE_SLP])
        alarms |= SX_ALM_UNCORR;
}

static void model_reset(void)
{
    memset(counters, 0, sizeof counters);
    alarms = 0;

    edge_now = 0;

    queue_clear(&tx.out);
    tx.started = 0;
    tx.frame_pos = 0;
    tx.mfas = 0;
    tx.sf_pos = -1;
    tx.fec_en = 0;
    tx.late = 0;
    tx.sf_first = 0;
    tx.fec_due = -1;
    tx.t119 = -1;
    tx.edge = 0;

    queue_clear(&rx.out);
    memset(rx.prev, 0, sizeof rx.prev);
    memset(rx.history, 0, sizeof rx.history);
    rx.words = 0;
    rx.oof = 1;
    rx.offset = 0;
    rx.frame_pos = 0;
    rx.bad_count = 0;
    rx.lock = 0;
    rx.have_last = 0;
    rx.last_mfas = 0;
    rx.flywheel = 0;
    rx.misses = 0;
    rx.lof = 0;
    rx.oof_words = 0;
    rx.if_words = 0;
    rx.sf_active = 0;
    rx.sf_pos = 0;
    rx.sf_ok = 0;
    rx.sf_bypass = 0;
    rx.sf_flushed = 0;
    rx.sf_first = 0;
    rx.bypass_due = -1;
    rx.t0 = 0;
    rx.t_last = 0;
    rx.edge = 0;

    queue_clear(&core.out);
    core.count = 0;
    core.flushed = 0;
    core.sf_first = 0;
    core.t0 = 0;
    core.t_last = 0;
    core.edge = 0;
}

void sx_m_init(int iteration_count)
{
    sx_m_init_params(iteration_count, 4);
}

void sx_m_init_params(int iteration_count, int engine_count)
{
    if (engine_count < 1 || engine_count > SX_ENGINES_MAX) {
        fprintf(stderr, "sx_model: DEC_ENGINES %d out of range\n", engine_count);
        abort();
    }
    sx_code_setup();
    started = 1;
    iterations = iteration_count < 0 ? 0 : iteration_count;
    dec_engines = engine_count;
    model_reset();
}

/* Cycles of one half-iteration, SX_HALF of the RTL */
static int half_cycles(void)
{
    static const int drain[SX_ENGINES_MAX] = SX_HALF_DRAIN_TABLE;

    return (SX_HALF_READS + dec_engines - 1) / dec_engines + drain[dec_engines - 1];
}

int sx_m_limit(const char *name)
{
    static const struct {
        const char *name;
        int         value;
    } limits[] = {
        {"SX_RX_DEADLINE", SX_RX_DEADLINE},
        {"SX_RX_FLUSH", SX_RX_FLUSH},
        {"SX_RX_START_TAIL", SX_RX_START_TAIL},
        {"SX_RX_START_LAT", SX_RX_START_LAT},
        {"SX_TX_LATE_SPAN", SX_TX_LATE_SPAN},
        {"SX_SCAN_CYCLES", SX_SCAN_CYCLES},
    };
    size_t i;

    if (name && strcmp(name, "SX_HALF") == 0)
        return half_cycles();
    for (i = 0; name && i < sizeof limits / sizeof limits[0]; i++)
        if (strcmp(name, limits[i].name) == 0)
            return limits[i].value;
    fprintf(stderr, "sx_model: unknown limit %s\n", name ? name : "(null)");
    abort();
}

void sx_m_reset(void)
{
    ensure_started();
    model_reset();
}

/* ----------------------------------------------------------------------------
 * Generators: xoshiro256** seeded through splitmix64
 * ---------------------------------------------------------------------------- */
static uint64_t splitmix64(uint64_t *x)
{
    uint64_t z = (*x += 0x9e3779b97f4a7c15ull);

    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
}

static void rng_seed(rng_t *rng, long long seed)
{
    uint64_t x = (uint64_t)seed;
    int i;

    for (i = 0; i < 4; i++)
        rng->state[i] = splitmix64(&x);
    rng->count = 0;
}

static uint64_t rotl(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

static uint64_t rng_next(rng_t *rng)
{
    uint64_t *s = rng->state;
    uint64_t result;
    uint64_t t;

    if ((s[0] | s[1] | s[2] | s[3]) == 0)
        rng_seed(rng, 0);
    result = rotl(s[1] * 5, 7) * 9;
    t = s[1] << 17;
    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

void sx_m_src_seed(long long seed)
{
    rng_seed(&src_rng, seed);
}

void sx_m_src_word(svBitVecVal *data, int *sof)
{
    int i;

    for (i = 0; i < SX_WORD_ELEMS; i += 2) {
        uint64_t value = rng_next(&src_rng);
        data[i] = (uint32_t)value;
        data[i + 1] = (uint32_t)(value >> 32);
    }
    if (sof)
        *sof = (src_rng.count % SX_FRAME_WORDS) == 0;
    src_rng.count++;
}

void sx_m_bsc_seed(long long seed)
{
    rng_seed(&bsc_rng, seed);
}

int sx_m_bsc_word(svBitVecVal *data, double ber)
{
    uint64_t threshold;
    int flips = 0;
    int bit;

    if (!(ber > 0.0))
        return 0;
    threshold = ber >= 1.0 ? ~0ull : (uint64_t)(ber * 18446744073709551616.0);
    for (bit = 0; bit < 256; bit++) {
        if (rng_next(&bsc_rng) < threshold) {
            data[bit >> 5] ^= 1u << (bit & 31);
            flips++;
        }
    }
    return flips;
}

/* ----------------------------------------------------------------------------
 * Word helpers
 * ---------------------------------------------------------------------------- */
static int word_byte(const uint32_t *word, int index)
{
    return (int)((word[7 - index / 4] >> (24 - 8 * (index & 3))) & 0xffu);
}

static void word_set_byte(uint32_t *word, int index, int value)
{
    int element = 7 - index / 4;
    int shift = 24 - 8 * (index & 3);

    word[element] = (word[element] & ~(0xffu << shift)) | ((uint32_t)(value & 0xff) << shift);
}

static int pair_byte(const uint32_t *first, const uint32_t *second, int index)
{
    return index < 32 ? word_byte(first, index) : word_byte(second, index - 32);
}

static void zero_fec_halves(uint32_t *word, int sf_word)
{
    int h;

    for (h = 2 * sf_word; h < 2 * sf_word + 2; h++)
        if (h % SX_OTU_HALVES >= SX_INFO_HALVES) {
            int base = (h & 1) ? 0 : 4;
            memset(&word[base], 0, 4 * sizeof(uint32_t));
        }
}

/* ----------------------------------------------------------------------------
 * Schedule cut by the read-out deadline
 * ---------------------------------------------------------------------------- */
static int schedule_halves(long long t0, long long t_last, long long t_end, int *scan)
{
    long long half = half_cycles();
    long long start = t_last + SX_RX_START_TAIL;
    long long left;
    long long halves;

    if (t_end + SX_RX_START_LAT > start)
        start = t_end + SX_RX_START_LAT;
    left = t0 + SX_RX_DEADLINE - start;

    /* A start past the deadline runs nothing, as the deadline counter holds
     * at zero rather than going negative. */
    halves = left < 0 ? 0 : left / half;
    if (halves > 2 * iterations)
        halves = 2 * iterations;
    *scan = left - halves * half >= SX_SCAN_CYCLES;
    return (int)halves;
}

static void decode_words(long long first, queue_t *queue, int count, int halves, int scan)
{
    sx_dec_stats_t stats;
    int skipped = 2 * iterations - halves + (scan ? 0 : 1);
    int w;

    memset(&stats, 0, sizeof stats);
    memset(work_words, 0, sizeof work_words);
    for (w = 0; w < count; w++)
        memcpy(work_words[w], queue_at(queue, first + w)->data, sizeof work_words[w]);
    sx_array_from_words(&work_array, (const uint32_t(*)[SX_WORD_ELEMS])work_words);
    sx_iterate(&work_array, halves, scan, &stats);
    sx_array_to_words(&work_array, work_words);
    count_stats(&stats);
    count_add(SX_CNT_DECODED, 1);
    if (skipped) {
        count_add(SX_CNT_SKIPPED, (uint64_t)skipped);
        alarms |= SX_ALM_SKIP;
    }
    for (w = 0; w < count; w++)
        memcpy(queue_at(queue, first + w)->data, work_words[w], sizeof work_words[w]);
}

static void release_words(queue_t *queue, long long first)
{
    long long index;

    for (index = first; index < queue->tail; index++)
        queue_at(queue, index)->final = 1;
}

/* ----------------------------------------------------------------------------
 * Transmit path
 * ---------------------------------------------------------------------------- */
static void tx_close_superframe(void)
{
    int w;

    for (w = 0; w < SX_SF_WORDS; w++)
        memcpy(work_words[w], queue_at(&tx.out, tx.sf_first + w)->data, sizeof work_words[w]);
    sx_array_from_words(&work_array, (const uint32_t(*)[SX_WORD_ELEMS])work_words);
    sx_encode(&work_array);
    sx_array_to_words(&work_array, work_words);
    for (w = 0; w < SX_SF_WORDS; w++) {
        entry_t *entry = queue_at(&tx.out, tx.sf_first + w);
        memcpy(entry->data, work_words[w], sizeof entry->data);
        entry->final = 1;
    }
}

/* Late superframe: FEC fields sent as zeros, counted whatever TX_FEC_EN */
static void tx_late(long long edge)
{
    long long index;

    if (tx.sf_pos < 0 || tx.t119 < 0 || tx.late || edge - tx.t119 <= SX_TX_LATE_SPAN)
        return;
    tx.late = 1;
    count_add(SX_CNT_TX_LATE, 1);
    alarms |= SX_ALM_TX_LATE;
    for (index = tx.sf_first; index < tx.out.tail; index++) {
        entry_t *entry = queue_at(&tx.out, index);
        int w = (int)(index - tx.sf_first);

        if (sx_word_has_fec(w))
            zero_fec_halves(entry->data, w);
        entry->final = 1;
    }
}

static void tx_push(const uint32_t *data, int sof, int ctrl, long long edge)
{
    uint32_t word[SX_WORD_ELEMS];
    int final = 1;
    int i;

    memcpy(word, data, sizeof word);
    tx.edge = edge;
    tx_late(edge);

    if (!tx.started) {
        if (sof) {
            tx.started = 1;
            tx.frame_pos = 0;
            tx.mfas = 0;
        }
    } else if (sof && tx.frame_pos != 0) {
        alarms |= SX_ALM_TX_SOF;
    }

    if (!tx.started) {
        queue_push(&tx.out, word, 0, 1);
        return;
    }

    /* Frame overhead */
    if (tx.frame_pos == 0) {
        for (i = 0; i < FAS_BYTES; i++)
            word_set_byte(word, i, fas_pattern[i]);
        word_set_byte(word, FAS_BYTES, tx.mfas);
        if ((tx.mfas & 3) == 0 && tx.sf_pos < 0) {
            tx.sf_pos = 0;
            tx.late = 0;
            tx.t119 = -1;
            tx.sf_first = tx.out.tail;
            tx.fec_due = -1;
            if (ctrl < 0)
                tx.fec_due = edge + 1;
            else
                tx.fec_en = ctrl & 1;
        }
    }
    if (tx.sf_pos == 119)
        tx.t119 = edge;

    /* FEC fields */
    if (tx.sf_pos >= 0 && sx_word_has_fec(tx.sf_pos)) {
        if (tx.fec_en && !tx.late)
            final = 0;
        else
            zero_fec_halves(word, tx.sf_pos);
    }
    queue_push(&tx.out, word, 0, final);

    if (tx.sf_pos >= 0 && ++tx.sf_pos == SX_SF_WORDS) {
        if (tx.fec_en && !tx.late)
            tx_close_superframe();
        tx.sf_pos = -1;
        tx.t119 = -1;
    }

    if (++tx.frame_pos == SX_FRAME_WORDS) {
        tx.frame_pos = 0;
        tx.mfas = (tx.mfas + 1) & 0xff;
    }
}

void sx_m_tx_push(const svBitVecVal *data, int sof, int ctrl)
{
    ensure_started();
    tx_push(data, sof, ctrl & 0x7fffffff, tx.edge + 1);
}

void sx_m_tx_push_at(const svBitVecVal *data, int sof)
{
    ensure_started();
    tx_push(data, sof, -1, edge_now);
}

int sx_m_tx_pop(svBitVecVal *data)
{
    ensure_started();
    return queue_pop(&tx.out, data, NULL);
}

/* ----------------------------------------------------------------------------
 * Receive path
 * ---------------------------------------------------------------------------- */
static void rx_enter_oof(void)
{
    rx.oof = 1;
    rx.bad_count = 0;
    alarms |= SX_ALM_OOF;
    if (rx.lock)
        alarms |= SX_ALM_LOM;
    rx.lock = 0;
    rx.have_last = 0;
    rx.misses = 0;
}

static void rx_mfas(int mfas)
{
    if (!rx.lock) {
        if (rx.have_last && mfas == ((rx.last_mfas + 1) & 0xff)) {
            rx.lock = 1;
            rx.flywheel = mfas;
            rx.misses = 0;
        }
    } else {
        rx.flywheel = (rx.flywheel + 1) & 0xff;
        if (mfas == rx.flywheel) {
            rx.misses = 0;
        } else if (++rx.misses == MFAS_MISSES) {
            rx.lock = 0;
            rx.misses = 0;
            alarms |= SX_ALM_LOM;
        }
    }
    rx.last_mfas = mfas;
    rx.have_last = 1;
}

/* Flush at the deadline: counted once, the later decision is ignored */
static void rx_flush(void)
{
    rx.sf_flushed = 1;
    count_add(SX_CNT_FLUSHED, 1);
    alarms |= SX_ALM_FLUSH;
    release_words(&rx.out, rx.sf_first);
}

static void rx_deadline(long long edge)
{
    if (rx.sf_active && !rx.sf_flushed && edge >= rx.t0 + SX_RX_FLUSH)
        rx_flush();
}

static void rx_close_superframe(long long edge)
{
    int halves;
    int scan;

    if (rx.sf_flushed)
        return;
    if (!rx.sf_ok) {
        rx_flush();
        return;
    }
    if (!rx.sf_bypass) {
        halves = schedule_halves(rx.t0, rx.t_last, edge, &scan);
        decode_words(rx.sf_first, &rx.out, SX_SF_WORDS, halves, scan);
    }
    release_words(&rx.out, rx.sf_first);
}

static void rx_push(const uint32_t *data, int ctrl, int lof_frames, long long edge)
{
    uint32_t word[SX_WORD_ELEMS];
    uint32_t found = 0;
    int slot;
    int frame_start = 0;
    int fas_bad = 0;
    int sof = 0;
    int final = 1;
    int o, i;

    rx.edge = edge;
    rx_deadline(edge);
    slot = (int)(rx.words % SX_FRAME_WORDS);

    /* FAS search at every offset while out of frame */
    if (rx.oof) {
        for (o = 0; o < 32; o++) {
            int match = 1;
            for (i = 0; i < FAS_BYTES && match; i++)
                match = pair_byte(rx.prev, data, o + i) == fas_pattern[i];
            if (match)
                found |= 1u << o;
        }
    }

    if (rx.oof) {
        uint32_t confirmed = found & rx.history[slot];
        if (confirmed) {
            o = 0;
            while (!((confirmed >> o) & 1))
                o++;
            rx.oof = 0;
            rx.offset = o;
            rx.frame_pos = 0;
            rx.bad_count = 0;
            frame_start = 1;
        }
    } else {
        rx.frame_pos = (rx.frame_pos + 1) % SX_FRAME_WORDS;
        if (rx.frame_pos == 0) {
            int errors = 0;
            frame_start = 1;
            for (i = 0; i < FAS_BYTES; i++)
                errors += __builtin_popcount((unsigned)(pair_byte(rx.prev, data, rx.offset + i)
                                                        ^ fas_pattern[i]));
            fas_bad = errors >= FAS_BAD_BITS;
            if (fas_bad) {
                alarms |= SX_ALM_SLIP;
                if (++rx.bad_count == FAS_BAD_FRAMES)
                    rx_enter_oof();
            } else {
                rx.bad_count = 0;
            }
        }
    }
    rx.history[slot] = found;

    /* Multiframe */
    if (frame_start && !rx.oof)
        rx_mfas(pair_byte(rx.prev, data, rx.offset + FAS_BYTES));

    /* Realigned word */
    for (i = 0; i < 32; i++)
        word_set_byte(word, i, pair_byte(rx.prev, data, rx.offset + i));

    /* Superframe end and decision */
    if (rx.sf_active) {
        rx.sf_pos++;
        if (rx.oof || !rx.lock || fas_bad)
            rx.sf_ok = 0;
        if (rx.sf_pos == SX_SF_WORDS) {
            rx_close_superframe(edge);
            rx.sf_active = 0;
        } else {
            rx.t_last = edge;
        }
    }

    /* Superframe start */
    if (!rx.sf_active && !rx.oof && rx.lock && frame_start && (rx.flywheel & 3) == 0) {
        rx.sf_active = 1;
        rx.sf_pos = 0;
        rx.sf_ok = 1;
        rx.sf_flushed = 0;
        rx.sf_first = rx.out.tail;
        rx.t0 = edge;
        rx.t_last = edge;
        rx.bypass_due = -1;
        if (ctrl < 0)
            rx.bypass_due = edge + 3;
        else
            rx.sf_bypass = (ctrl >> 1) & 1;
    }

    if (rx.sf_active) {
        sof = rx.sf_pos % SX_FRAME_WORDS == 0;
        final = rx.sf_flushed;
    }
    queue_push(&rx.out, word, sof, final);

    /* Loss of frame */
    if (rx.oof) {
        rx.if_words = 0;
        if (!rx.lof && ++rx.oof_words >= (long long)lof_frames * SX_FRAME_WORDS) {
            rx.lof = 1;
            alarms |= SX_ALM_LOF;
        }
    } else {
        rx.oof_words = 0;
        if (rx.lof && ++rx.if_words >= (long long)lof_frames * SX_FRAME_WORDS) {
            rx.lof = 0;
            rx.if_words = 0;
        }
    }

    memcpy(rx.prev, data, sizeof rx.prev);
    rx.words++;
}

void sx_m_rx_push(const svBitVecVal *data, int ctrl, int lof_frames)
{
    ensure_started();
    rx_push(data, ctrl & 0x7fffffff, lof_frames, rx.edge + 1);
}

void sx_m_rx_push_at(const svBitVecVal *data, int lof_frames)
{
    ensure_started();
    rx_push(data, -1, lof_frames, edge_now);
}

int sx_m_rx_pop(svBitVecVal *data, int *sof)
{
    ensure_started();
    return queue_pop(&rx.out, data, sof);
}

int sx_m_rx_status(void)
{
    ensure_started();
    return (rx.oof ? 1 : 0) | (rx.lof ? 2 : 0) | (rx.lock ? 4 : 0) | (tx.started ? 8 : 0);
}

int sx_m_tx_status(void)
{
    return sx_m_rx_status();
}

int sx_m_alarm(void)
{
    ensure_started();
    return alarms;
}

void sx_m_alarm_clear(int mask)
{
    ensure_started();
    alarms &= ~mask;
}

/* ----------------------------------------------------------------------------
 * Core path
 * ---------------------------------------------------------------------------- */
static void core_flush(void)
{
    core.flushed = 1;
    count_add(SX_CNT_FLUSHED, 1);
    alarms |= SX_ALM_FLUSH;
    release_words(&core.out, core.sf_first);
}

static void core_deadline(long long edge)
{
    if (core.count > 0 && !core.flushed && edge >= core.t0 + SX_RX_FLUSH)
        core_flush();
}

static void core_push(const uint32_t *data, long long edge)
{
    core.edge = edge;
    core_deadline(edge);
    if (core.count == SX_SF_WORDS)
        return;
    if (core.count == 0) {
        core.sf_first = core.out.tail;
        core.flushed = 0;
        core.t0 = edge;
    }
    core.t_last = edge;
    queue_push(&core.out, data, core.count % SX_FRAME_WORDS == 0, core.flushed);
    core.count++;
}

static void core_decide(int decode, long long edge)
{
    int halves;
    int scan;

    core_deadline(edge);
    if (core.count == 0)
        return;
    if (!core.flushed) {
        if (!decode) {
            core_flush();
        } else {
            halves = schedule_halves(core.t0, core.t_last, edge, &scan);
            decode_words(core.sf_first, &core.out, core.count, halves, scan);
        }
    }
    release_words(&core.out, core.sf_first);
    core.count = 0;
    core.flushed = 0;
}

void sx_m_core_push(const svBitVecVal *data)
{
    ensure_started();
    core_push(data, core.edge + 1);
}

void sx_m_core_decode(int decode)
{
    ensure_started();
    core_decide(decode, core.edge + 1);
}

void sx_m_core_push_at(const svBitVecVal *data)
{
    ensure_started();
    core_push(data, edge_now);
}

void sx_m_core_decide(int decode)
{
    ensure_started();
    core_decide(decode, edge_now);
}

int sx_m_core_pop(svBitVecVal *data)
{
    ensure_started();
    return queue_pop(&core.out, data, NULL);
}

/* ----------------------------------------------------------------------------
 * Edges
 * ---------------------------------------------------------------------------- */
void sx_m_edge(long long edge, int ctrl)
{
    ensure_started();
    edge_now = edge;

    /* Control capture, seen as it stood before this edge's write */
    if (tx.fec_due >= 0 && edge >= tx.fec_due) {
        tx.fec_en = ctrl & 1;
        tx.fec_due = -1;
    }
    if (rx.bypass_due >= 0 && edge >= rx.bypass_due) {
        rx.sf_bypass = (ctrl >> 1) & 1;
        rx.bypass_due = -1;
    }

    tx_late(edge);
    rx_deadline(edge);
    core_deadline(edge);
}

/* ----------------------------------------------------------------------------
 * Counters
 * ---------------------------------------------------------------------------- */
long long sx_m_counter(int index)
{
    ensure_started();
    if (index < 0 || index >= SX_CNT_NUM)
        return 0;
    return (long long)counters[index];
}

void sx_m_counter_clear(int index)
{
    ensure_started();
    if (index >= 0 && index < SX_CNT_NUM)
        counters[index] = 0;
}

/* ----------------------------------------------------------------------------
 * Code primitives
 * ---------------------------------------------------------------------------- */
int sx_m_syndrome(int code, const svBitVecVal *row_bits, svBitVecVal *syn)
{
    uint32_t value = 0;
    int col;

    ensure_started();
    for (col = 0; col < SX_CODE_LEN; col++)
        if ((row_bits[col >> 5] >> (col & 31)) & 1)
            value ^= sx_contrib_col(code, col);
    if (syn)
        syn[0] = value;
    return (int)value;
}

int sx_m_decode_word(int code, int syn, int *fail, int *pos0, int *pos1, int *pos2)
{
    int columns[3];
    int failed;
    int count;

    ensure_started();
    count = sx_decode(code, (uint32_t)syn, &failed, columns);
    if (fail)
        *fail = failed;
    if (pos0)
        *pos0 = columns[0];
    if (pos1)
        *pos1 = columns[1];
    if (pos2)
        *pos2 = columns[2];
    return count;
}

int sx_m_contrib(int code, int column)
{
    ensure_started();
    return (int)sx_contrib_col(code, column);
}

int sx_m_generator(int code, svBitVecVal *poly)
{
    uint64_t g;

    ensure_started();
    g = sx_generator(code);
    if (poly) {
        poly[0] = (uint32_t)g;
        poly[1] = (uint32_t)(g >> 32);
    }
    return 32;
}

int sx_m_slope_row(int row, int column)
{
    ensure_started();
    return sx_slope_row(row & 511, column & 1023);
}
