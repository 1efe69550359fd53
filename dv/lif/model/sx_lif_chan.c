/* ============================================================================
 * sx_lif_chan.c : four-lane channel with skew, offsets and errors
 * ============================================================================ */
#include <limits.h>
#include <math.h>
#include <string.h>

#include "sx_lif_model.h"
#include "sx_lif_model_int.h"

#define CHAN_RING 16384
#define TIME_RING 16384

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */
static struct {
    int stream;
    int lag;
    int map[LIF_LANES];
    long long delay[LIF_LANES];
    uint64_t word[LIF_LANES][CHAN_RING];
    long long meta[LIF_LANES][CHAN_RING];
    long long produced;
    double time[LIF_LANES][TIME_RING];
    long long last_k[LIF_LANES];
    double ber;
    long long ber_from;
    long long ber_until;
    long long gap[LIF_LANES];
    long long base_frame[LIF_RING_FRAMES];
    long long base_word[LIF_RING_FRAMES];
    uint64_t rng;
    uint64_t noise_seed;
    long long bit_errors;
    int underrun;
} ch;

static long long floor_div(long long value, long long divisor)
{
    return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

/* ----------------------------------------------------------------------------
 * Setup
 * ---------------------------------------------------------------------------- */
void lif_chan_init(uint64_t seed)
{
    memset(&ch, 0, sizeof(ch));
    ch.stream = 1;
    ch.lag = 4;
    ch.rng = seed;
    ch.noise_seed = lif_splitmix(&ch.rng);
    ch.ber_until = LLONG_MAX;
    for (int slot = 0; slot < LIF_RING_FRAMES; slot++) ch.base_frame[slot] = -1;
    for (int lane = 0; lane < LIF_LANES; lane++) {
        ch.map[lane] = lane;
        ch.delay[lane] = 64 * ch.lag;
        ch.last_k[lane] = -1;
    }
}

void lif_c_config(int stream, int lag)
{
    ch.stream = stream;
    ch.lag = lag;
}

void lif_c_lane(int lane, int logical, int skew_words, int offset_bits)
{
    ch.map[lane] = logical;
    ch.delay[lane] = 64LL * (ch.lag + skew_words) + offset_bits;
}

void lif_c_map(int lane, int logical)
{
    ch.map[lane] = logical;
}

/* A positive slip repeats bits, a negative one drops them */
void lif_c_slip(int lane, int bits)
{
    ch.delay[lane] += bits;
}

/* ----------------------------------------------------------------------------
 * Logical lane words
 * ---------------------------------------------------------------------------- */
void lif_chan_append(const uint64_t *lanes, long long meta)
{
    int slot = (int)(ch.produced % CHAN_RING);
    if (meta >= 0 && meta % LIF_FRAME_WORDS == 0) {
        int frame_slot = (int)((meta / LIF_FRAME_WORDS) % LIF_RING_FRAMES);
        ch.base_frame[frame_slot] = meta / LIF_FRAME_WORDS;
        ch.base_word[frame_slot] = ch.produced;
    }
    for (int lane = 0; lane < LIF_LANES; lane++) {
        ch.word[lane][slot] = lanes[lane];
        ch.meta[lane][slot] = meta;
    }
    ch.produced++;
}

void lif_c_push(long long lane0, long long lane1, long long lane2, long long lane3,
                long long meta)
{
    uint64_t lanes[LIF_LANES] = {(uint64_t)lane0, (uint64_t)lane1, (uint64_t)lane2,
                                 (uint64_t)lane3};
    lif_chan_append(lanes, meta);
}

/* Line noise before a stream starts or where it is missing */
static uint64_t noise(int lane, long long word)
{
    uint64_t state = ch.noise_seed ^ ((uint64_t)lane << 56) ^ (uint64_t)word;
    return lif_splitmix(&state);
}

static uint64_t fetch(int lane, long long word)
{
    if (word < 0) return noise(lane, word);
    if (word >= ch.produced) {
        if (ch.stream == 1) {
            while (word >= ch.produced) lif_gen_frame();
        } else {
            ch.underrun = 1;
            return noise(lane, word);
        }
    }
    if (word < ch.produced - CHAN_RING) {
        ch.underrun = 1;
        return noise(lane, word);
    }
    return ch.word[lane][word % CHAN_RING];
}

static long long fetch_meta(int lane, long long word)
{
    if (word < 0 || word >= ch.produced || word < ch.produced - CHAN_RING) return -1;
    return ch.meta[lane][word % CHAN_RING];
}

/* ----------------------------------------------------------------------------
 * Errors
 * ---------------------------------------------------------------------------- */
static long long draw_gap(void)
{
    double u;
    if (ch.ber <= 0.0) return LLONG_MAX;
    u = ((double)(lif_splitmix(&ch.rng) >> 11) + 1.0) / 9007199254740993.0;
    return (long long)floor(log(u) / log1p(-ch.ber));
}

/* Book an error at bit t of word n of logical lane L in the frame it carries */
static void record_error(int lane, long long word, int t)
{
    long long meta = fetch_meta(lane, word);
    lif_frame *frame;
    int otu_word;
    int index;
    if (meta < 0) return;
    frame = lif_frame_at(ch.stream, meta / LIF_FRAME_WORDS);
    if (frame == NULL) return;
    lif_lane_bit(frame->mfas, lane, (int)(meta % LIF_FRAME_WORDS), t, &otu_word, &index);
    lif_flip_bit(frame->err[otu_word], index);
    if (meta % LIF_FRAME_WORDS == 0 && ((lane - frame->mfas) & 3) == 0) {
        if (t < LIF_FAS_BITS) frame->fas_err++;
        else if (t < LIF_FAS_BITS + 8) frame->mfas_err++;
    }
}

static long long position_of(int lane)
{
    return floor_div(64LL * ch.last_k[lane] - ch.delay[lane], 64);
}

/* Errors apply to logical lane words from a point a little past every lane's
 * read position, so that every marker is either wholly inside or outside. */
void lif_c_ber(double ber, int on)
{
    long long latest = LLONG_MIN;
    for (int lane = 0; lane < LIF_LANES; lane++)
        if (position_of(lane) > latest) latest = position_of(lane);
    if (on) {
        ch.ber = ber;
        ch.ber_from = latest + 16;
        ch.ber_until = LLONG_MAX;
        for (int lane = 0; lane < LIF_LANES; lane++) ch.gap[lane] = draw_gap();
    } else {
        ch.ber_until = latest + 16;
    }
}

long long lif_c_ber_from(void)
{
    return ch.ber_from;
}

long long lif_c_ber_until(void)
{
    return ch.ber_until;
}

long long lif_c_bit_errors(void)
{
    return ch.bit_errors;
}

/* ----------------------------------------------------------------------------
 * Lane clock pops
 * ---------------------------------------------------------------------------- */
long long lif_c_pop(int lane, long long k, double sample_time)
{
    int logical = ch.map[lane];
    long long start = 64LL * k - ch.delay[lane];
    long long first = floor_div(start, 64);
    int shift = (int)(start - 64 * first);
    uint64_t value = fetch(logical, first);

    if (shift != 0) value = (value << shift) | (fetch(logical, first + 1) >> (64 - shift));

    if (ch.ber > 0.0) {
        for (int t = 0; t < 64; t++) {
            long long position = start + t;
            long long word = floor_div(position, 64);
            if (word < 0 || word < ch.ber_from || word >= ch.ber_until) continue;
            if (ch.gap[lane] > 0) {
                ch.gap[lane]--;
                continue;
            }
            value ^= 1ull << (63 - t);
            ch.bit_errors++;
            record_error(logical, word, (int)(position - 64 * word));
            ch.gap[lane] = draw_gap();
        }
    }

    ch.time[lane][k % TIME_RING] = sample_time;
    ch.last_k[lane] = k;
    return (long long)value;
}

/* ----------------------------------------------------------------------------
 * Positions and times
 * ---------------------------------------------------------------------------- */
long long lif_c_position(int lane)
{
    return position_of(lane);
}

long long lif_c_delay(int lane)
{
    return ch.delay[lane];
}

/* Sample time of the pop holding the last bit of word n of a logical lane */
double lif_c_word_time(int logical, long long word)
{
    for (int lane = 0; lane < LIF_LANES; lane++) {
        long long k;
        if (ch.map[lane] != logical) continue;
        k = floor_div(64 * word + 63 + ch.delay[lane], 64);
        if (k > ch.last_k[lane] || k <= ch.last_k[lane] - TIME_RING || k < 0) return -1.0;
        return ch.time[lane][k % TIME_RING];
    }
    return -1.0;
}

/* Channel word of word 0 of a frame, extrapolated for frames not yet sent */
long long lif_c_frame_base(long long frame)
{
    long long known = lif_m_frames(ch.stream) - 1;
    int slot;
    if (frame < 0) return -1;
    slot = (int)(frame % LIF_RING_FRAMES);
    if (ch.base_frame[slot] == frame) return ch.base_word[slot];
    for (long long back = known; back >= 0 && back > known - 4; back--) {
        slot = (int)(back % LIF_RING_FRAMES);
        if (ch.base_frame[slot] == back && frame > back)
            return ch.base_word[slot] + (frame - back) * LIF_FRAME_WORDS;
    }
    return -1;
}

/* Frame carried by a channel word, -1 for fill */
long long lif_c_frame_of(int logical, long long word)
{
    long long meta = fetch_meta(logical, word);
    return meta < 0 ? -1 : meta / LIF_FRAME_WORDS;
}

/* Channel word of the first marker at or after channel word n on the
 * logical lane of a lane */
long long lif_c_marker_after(int lane, long long word)
{
    int logical = ch.map[lane];
    long long known = lif_m_frames(ch.stream) - 1;
    long long frame = -1;
    int base;
    if (known < 0) return -1;
    base = lif_m_frame_mfas(ch.stream, known);
    for (long long back = known; back >= 0 && back > known - LIF_RING_FRAMES / 2; back--) {
        long long start = lif_c_frame_base(back);
        if (start >= 0 && start < word) {
            frame = back + 1;
            break;
        }
    }
    if (frame < 0) return -1;

    /* Frames not sent yet continue the MFAS count */
    for (int step = 0; step < 4; step++, frame++) {
        int mfas = lif_m_frame_mfas(ch.stream, frame);
        if (mfas < 0) mfas = (int)((base + frame - known) & 0xFF);
        if ((mfas & 3) == logical) return lif_c_frame_base(frame);
    }
    return -1;
}

int lif_c_underrun(void)
{
    return ch.underrun;
}
