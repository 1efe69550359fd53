/* ============================================================================
 * sx_lif_lock.c : receive lane marker search and lock
 * ============================================================================ */
#include <string.h>

#include "sx_lif_model.h"
#include "sx_lif_model_int.h"

#define LOCK_EVENTS 4096
#define NO_HIT      (-1)

typedef struct {
    int kind;
    long long k;
    int offset;
    int mfas;
    double time;
} lock_event;

typedef struct {
    int state;
    int count;
    int offset;
    int mfas;
    int misses;
    int have_previous;
    uint64_t previous;

    /* Candidate of the word before a marker position */
    int held;
    int held_offset;
    int held_mfas;
    long long held_k;

    /* Bad marker at c = 0, decided at c = 1 */
    int pending;

    long long totals[LIF_L_KINDS];
    long long events;
    lock_event ring[LOCK_EVENTS];
} lock_lane;

static lock_lane lanes[LIF_LANES];
static int mfas_mask = 0xFF;

/* ----------------------------------------------------------------------------
 * Search
 * ---------------------------------------------------------------------------- */
static uint64_t aligned_word(uint64_t previous, uint64_t current, int offset)
{
    if (offset == 0) return previous;
    return (previous << offset) | (current >> (64 - offset));
}

static uint64_t aligned_fas(uint64_t aligned)
{
    return aligned >> 16;
}

static int aligned_mfas(uint64_t aligned)
{
    return (int)((aligned >> 8) & 0xFF) ^ mfas_mask;
}

/* At most SX_LIF_FAS_TOL FAS bits wrong and the expected MFAS */
static int good_marker(uint64_t aligned, int mfas)
{
    return __builtin_popcountll(aligned_fas(aligned) ^ LIF_FAS) <= LIF_FAS_TOL &&
           aligned_mfas(aligned) == mfas;
}

/* Lowest offset with the exact FAS, other than skip */
static int lowest_hit(uint64_t previous, uint64_t current, int skip)
{
    for (int offset = 0; offset < 64; offset++) {
        if (offset == skip) continue;
        if (aligned_fas(aligned_word(previous, current, offset)) == LIF_FAS) return offset;
    }
    return NO_HIT;
}

/* ----------------------------------------------------------------------------
 * Events
 * ---------------------------------------------------------------------------- */
static void note(lock_lane *lane, int kind, long long k, int offset, int mfas, double time)
{
    lock_event *event = &lane->ring[lane->events % LOCK_EVENTS];
    event->kind = kind;
    event->k = k;
    event->offset = offset;
    event->mfas = mfas;
    event->time = time;
    lane->events++;
    lane->totals[kind]++;
}

/* The hit becomes the candidate of CONFIRM, its word counted as c = 0 */
static void confirm_from(lock_lane *lane, int offset, int mfas, int count)
{
    lane->state = LIF_CONFIRM;
    lane->offset = offset;
    lane->mfas = mfas;
    lane->count = count;
    lane->held = 0;
    lane->pending = 0;
}

static void slip(lock_lane *lane, long long k, double time, int offset, int mfas, int count)
{
    note(lane, LIF_L_SLIP, k, offset, mfas, time);
    note(lane, LIF_L_LOSS, k, offset, mfas, time);
    confirm_from(lane, offset, mfas, count);
}

/* ----------------------------------------------------------------------------
 * One lane word taken from the FIFO
 * ---------------------------------------------------------------------------- */
static void lock_word(lock_lane *lane, long long k, uint64_t current, double time)
{
    uint64_t previous = lane->previous;
    uint64_t marker;
    int hit;
    int good;

    lane->previous = current;
    if (!lane->have_previous) {
        lane->have_previous = 1;
        return;
    }

    /* Hunt */
    if (lane->state == LIF_HUNT) {
        hit = lowest_hit(previous, current, NO_HIT);
        if (hit != NO_HIT) {
            note(lane, LIF_L_CONFIRM, k, hit, aligned_mfas(aligned_word(previous, current, hit)), time);
            confirm_from(lane, hit, aligned_mfas(aligned_word(previous, current, hit)), 0);
        }
        return;
    }

    lane->count = (lane->count + 1) % LIF_MARKER_WORDS;
    marker = aligned_word(previous, current, lane->offset);

    /* Confirm */
    if (lane->state == LIF_CONFIRM) {
        if (lane->count != 0) return;
        if (good_marker(marker, (lane->mfas + 4) & 0xFF)) {
            lane->state = LIF_LOCK;
            lane->mfas = (lane->mfas + 4) & 0xFF;
            lane->misses = 0;
            lane->held = 0;
            lane->pending = 0;
            note(lane, LIF_L_LOCK, k, lane->offset, lane->mfas, time);
            return;
        }
        hit = lowest_hit(previous, current, NO_HIT);
        if (hit != NO_HIT) {
            int mfas = aligned_mfas(aligned_word(previous, current, hit));
            note(lane, LIF_L_CONFIRM, k, hit, mfas, time);
            confirm_from(lane, hit, mfas, 0);
        } else {
            note(lane, LIF_L_HUNT, k, NO_HIT, 0, time);
            lane->state = LIF_HUNT;
        }
        return;
    }

    /* Lock: word before the marker position */
    if (lane->count == LIF_MARKER_WORDS - 1) {
        hit = lowest_hit(previous, current, NO_HIT);
        if (hit != NO_HIT) {
            lane->held = 1;
            lane->held_offset = hit;
            lane->held_mfas = aligned_mfas(aligned_word(previous, current, hit));
            lane->held_k = k;
            note(lane, LIF_L_HELD, k, hit, lane->held_mfas, time);
        }
        return;
    }

    /* Lock: marker position. A hit in this word is nearer the expected
     * position than a held one, so it is taken first. */
    if (lane->count == 0) {
        lane->mfas = (lane->mfas + 4) & 0xFF;
        good = good_marker(marker, lane->mfas);
        hit = lowest_hit(previous, current, lane->offset);
        if (hit != NO_HIT)
            note(lane, LIF_L_MARKER_HIT, k, hit, aligned_mfas(aligned_word(previous, current, hit)), time);
        if (good) {
            if (lane->held) note(lane, LIF_L_DISCARD, k, lane->held_offset, lane->held_mfas, time);
            lane->held = 0;
            lane->misses = 0;
            return;
        }
        if (hit != NO_HIT) {
            slip(lane, k, time, hit, aligned_mfas(aligned_word(previous, current, hit)), 0);
            return;
        }
        if (lane->held) {
            slip(lane, k, time, lane->held_offset, lane->held_mfas, (int)(k - lane->held_k));
            return;
        }
        lane->pending = 1;
        return;
    }

    /* Lock: word after a bad marker */
    if (lane->count == 1 && lane->pending) {
        lane->pending = 0;
        hit = lowest_hit(previous, current, NO_HIT);
        if (hit != NO_HIT) {
            slip(lane, k, time, hit, aligned_mfas(aligned_word(previous, current, hit)), 0);
            return;
        }
        note(lane, LIF_L_BAD, k, lane->offset, lane->mfas, time);
        lane->misses++;
        if (lane->misses >= LIF_LOSS_MISSES) {
            note(lane, LIF_L_LOSS, k, lane->offset, lane->mfas, time);
            note(lane, LIF_L_HUNT, k, NO_HIT, 0, time);
            lane->state = LIF_HUNT;
        }
        return;
    }

    /* Lock: a hit one word after a good marker changes nothing */
    if (lane->count == 1) {
        hit = lowest_hit(previous, current, NO_HIT);
        if (hit != NO_HIT)
            note(lane, LIF_L_AFTER_HIT, k, hit, aligned_mfas(aligned_word(previous, current, hit)), time);
    }
}

/* ----------------------------------------------------------------------------
 * Interface
 * ---------------------------------------------------------------------------- */
void lif_l_init(void)
{
    memset(lanes, 0, sizeof(lanes));
    mfas_mask = 0xFF;
}

void lif_l_mask(int descramble)
{
    mfas_mask = descramble ? 0xFF : 0x00;
}

/* Lane reset, FIFO overflow, watchdog or descramble change: hunt again, with
 * no previous word until the next word taken */
void lif_l_restart(int lane)
{
    lock_lane *state = &lanes[lane];
    if (state->state == LIF_LOCK) note(state, LIF_L_RESTART, -1, NO_HIT, 0, 0.0);
    state->state = LIF_HUNT;
    state->have_previous = 0;
    state->held = 0;
    state->pending = 0;
    state->misses = 0;
}

void lif_l_word(int lane, long long k, long long word, double time)
{
    lock_word(&lanes[lane], k, (uint64_t)word, time);
}

int lif_l_state(int lane)
{
    return lanes[lane].state;
}

int lif_l_offset(int lane)
{
    return lanes[lane].offset;
}

int lif_l_count(int lane)
{
    return lanes[lane].count;
}

long long lif_l_total(int lane, int kind)
{
    if (kind < 0 || kind >= LIF_L_KINDS) return -1;
    return lanes[lane].totals[kind];
}

long long lif_l_events(int lane)
{
    return lanes[lane].events;
}

/* Event n of a lane, 0 once it has left the ring */
int lif_l_event(int lane, long long index, int *kind, long long *k, int *offset, int *mfas,
                double *time)
{
    lock_lane *state = &lanes[lane];
    lock_event *event;
    if (index < 0 || index >= state->events || index < state->events - LOCK_EVENTS) return 0;
    event = &state->ring[index % LOCK_EVENTS];
    *kind = event->kind;
    *k = event->k;
    *offset = event->offset;
    *mfas = event->mfas;
    *time = event->time;
    return 1;
}
