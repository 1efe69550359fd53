/* ============================================================================
 * sx_lif_model_cli.c : line interface model self-checks
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sx_lif_model.h"
#include "sx_lif_model_int.h"

static int failures;

static void check(int ok, const char *name, long long detail)
{
    if (!ok) {
        if (failures < 10) printf("FAIL %s (%lld)\n", name, detail);
        failures++;
    }
}

/* ----------------------------------------------------------------------------
 * Scrambler against its recurrence
 * ---------------------------------------------------------------------------- */
/* With the output on bit 15 and bits 15, 11, 2 and 0 fed back into bit 0,
 * the output sequence obeys o[n+16] = o[n+15] ^ o[n+13] ^ o[n+4] ^ o[n],
 * and its first 16 bits are the all-ones start state. */
static void check_scrambler(void)
{
    int total = LIF_FRAME_WORDS * 256 - LIF_FAS_BITS;
    unsigned char *out = malloc((size_t)total);
    lif_m_init(1);
    svBitVecVal mask[8];
    for (int position = 0; position < LIF_FRAME_WORDS * 256; position++) {
        int word = position / 256;
        int index = 255 - position % 256;
        lif_m_scr_word(word, mask);
        if (position < LIF_FAS_BITS) check(!lif_get_bit(mask, index), "FAS bits in clear", position);
        else out[position - LIF_FAS_BITS] = (unsigned char)lif_get_bit(mask, index);
    }
    for (int n = 0; n < 16; n++) check(out[n] == 1, "start state all ones", n);
    for (int n = 0; n + 16 < total; n++)
        check(out[n + 16] == (out[n + 15] ^ out[n + 13] ^ out[n + 4] ^ out[n]), "recurrence", n);
    free(out);
    printf("scrambler: %d bits checked against x^16 + x^12 + x^3 + x + 1\n", total);
}

/* ----------------------------------------------------------------------------
 * Transmit model: lock, dealing and lock loss
 * ---------------------------------------------------------------------------- */
static void check_transmit(void)
{
    svBitVecVal data[8];
    svBitVecVal expect[8];
    long long lane[4];
    long long meta;
    int first_data = -1;
    int words = 0;
    long long sent = 0;

    lif_m_init(11);
    for (int frame = 0; frame < 12; frame++) {
        for (int word = 0; word < LIF_FRAME_WORDS; word++) {
            lif_m_src_word(0, data);
            lif_m_tx_push(data, frame % 3 != 2);
            words++;
        }
    }
    check(lif_m_tx_state() == LIF_LOCK, "transmit lock", lif_m_tx_state());
    for (int index = 0; index < lif_m_tx_entries(); index++) {
        lif_m_tx_entry(index, &lane[0], &lane[1], &lane[2], &lane[3], &meta);
        if (meta >= 0 && first_data < 0) first_data = index;
        if (meta < 0) continue;
        sent++;

        /* Rebuild the two blocks of each lane word pair and compare */
        {
            long long frame = meta / LIF_FRAME_WORDS;
            int lane_word = (int)(meta % LIF_FRAME_WORDS);
            int mfas = lif_m_frame_mfas(0, frame);
            for (int logical = 0; logical < 4; logical++) {
                for (int t = 0; t < 64; t++) {
                    int otu_word;
                    int bit_index;
                    int got = (int)(((unsigned long long)lane[logical] >> (63 - t)) & 1);
                    lif_lane_bit(mfas, logical, lane_word, t, &otu_word, &bit_index);
                    lif_m_rx_expect(0, frame, otu_word, 0, expect);
                    check(got == lif_get_bit(expect, bit_index), "dealt bit", meta);
                }
            }
        }
    }
    /* The first FAS is hunted at word 0, confirmed at word 510 and sent */
    check(first_data == LIF_FRAME_WORDS, "first frame sent is the confirming one", first_data);
    check(sent == (long long)words - LIF_FRAME_WORDS, "every locked word sent", sent);

    /* Marker of frame with MFAS m on lane m mod 4, MFAS seen through 0xFF */
    for (long long frame = 0; frame < lif_m_frames(0); frame++) {
        int mfas = lif_m_frame_mfas(0, frame);
        lif_m_rx_expect(0, frame, 0, 0, expect);
        check((int)((lif_get64(expect, 255) >> 8) & 0xFF) ==
                  ((frame % 3 != 1) ? (mfas ^ 0xFF) : mfas),
              "MFAS on the lanes", frame);
    }

    /* Five frames with a bad FAS end the lock */
    lif_m_src_fas_error(0, 5);
    for (int word = 0; word < 6 * LIF_FRAME_WORDS; word++) {
        lif_m_src_word(0, data);
        lif_m_tx_push(data, 1);
    }
    check(lif_m_tx_lock_losses() == 1 && lif_m_tx_state() != LIF_LOCK, "lock lost",
          lif_m_tx_lock_losses());
    printf("transmit: %d words, %lld entries of data checked bit by bit\n", words, sent);
}

/* ----------------------------------------------------------------------------
 * Channel: skew, offsets and errors booked where they land
 * ---------------------------------------------------------------------------- */
static void check_channel(void)
{
    int skew[4] = {0, 79, 13, 40};
    int offset[4] = {0, 63, 17, 32};
    int map[4] = {2, 0, 3, 1};
    long long checked = 0;
    long long pops = 6 * LIF_MARKER_WORDS;
    static uint64_t got[4][6 * LIF_MARKER_WORDS];

    lif_m_init(23);
    lif_c_config(1, 4);
    for (int lane = 0; lane < 4; lane++) lif_c_lane(lane, map[lane], skew[lane], offset[lane]);
    for (long long k = 0; k < pops; k++) {
        if (k == 300) lif_c_ber(1e-2, 1);
        for (int lane = 0; lane < 4; lane++) got[lane][k] = (uint64_t)lif_c_pop(lane, k, (double)k);
    }

    /* Every delivered bit equals the bit of the recorded frame, errors included */
    for (int lane = 0; lane < 4; lane++) {
        long long delay = lif_c_delay(lane);
        for (long long k = 0; k < pops; k++) {
            for (int t = 0; t < 64; t++) {
                long long position = 64 * k + t - delay;
                long long word;
                long long frame;
                int lane_word;
                int otu_word;
                int bit_index;
                svBitVecVal expect[8];
                if (position < 0) continue;
                word = position / 64;
                frame = word / LIF_FRAME_WORDS;
                lane_word = (int)(word % LIF_FRAME_WORDS);
                if (!lif_m_frame_known(1, frame)) continue;
                lif_lane_bit(lif_m_frame_mfas(1, frame), map[lane], lane_word, (int)(position % 64),
                             &otu_word, &bit_index);
                lif_m_rx_expect(1, frame, otu_word, 0, expect);
                check((int)((got[lane][k] >> (63 - t)) & 1) == lif_get_bit(expect, bit_index),
                      "channel bit", 64 * k + t);
                checked++;
            }
        }
    }
    check(lif_c_bit_errors() > 500, "errors injected", lif_c_bit_errors());
    printf("channel: %lld bits checked, %lld errors booked\n", checked, lif_c_bit_errors());
}

/* ----------------------------------------------------------------------------
 * Lane lock: emulated markers, a corrupted marker and slips
 * ---------------------------------------------------------------------------- */
static long long lock_k;

static void lock_run(long long words)
{
    for (long long end = lock_k + words; lock_k < end; lock_k++)
        for (int lane = 0; lane < 4; lane++)
            lif_l_word(lane, lock_k, lif_c_pop(lane, lock_k, (double)lock_k), (double)lock_k);
}

/* Events of one kind since an index, and the last one's edge and offset */
static int lock_count(int lane, long long from, int kind, long long *k, int *offset)
{
    int found = 0;
    for (long long index = from; index < lif_l_events(lane); index++) {
        int got;
        long long edge;
        int hit;
        int mfas;
        double when;
        if (!lif_l_event(lane, index, &got, &edge, &hit, &mfas, &when) || got != kind) continue;
        found++;
        *k = edge;
        *offset = hit;
    }
    return found;
}

/* Next marker frame of a logical lane that the generator has not begun */
static long long lock_marker_frame(int logical)
{
    long long frame = lif_m_frames(1) + 2;
    while (((lif_m_src_mfas(1) + (frame - lif_m_frames(1))) & 3) != logical) frame++;
    return frame;
}

static void check_lock(void)
{
    int offset[4] = {0, 63, 17, 52};
    long long from[4];
    long long k = -1;
    long long held_k = -1;
    int hit = -1;
    long long frame;

    lif_m_init(29);
    lif_c_config(1, 4);
    for (int lane = 0; lane < 4; lane++) lif_c_lane(lane, lane, 0, offset[lane]);
    lock_k = 0;

    /* Locked at the second marker with the channel offset */
    lock_run(3 * LIF_MARKER_WORDS);
    for (int lane = 0; lane < 4; lane++) {
        check(lif_l_state(lane) == LIF_LOCK && lif_l_offset(lane) == offset[lane], "lane lock", lane);
        check(lif_l_total(lane, LIF_L_LOCK) == 1 && lif_l_total(lane, LIF_L_SLIP) == 0, "one lock", lane);
        from[lane] = lif_l_events(lane);
    }

    /* FAS one word before a good marker is held and discarded */
    frame = lock_marker_frame(3);
    lif_m_gen_emulate_at(frame, 3, -64);
    lock_run(2 * LIF_MARKER_WORDS);
    check(lock_count(3, from[3], LIF_L_HELD, &held_k, &hit) == 1 && hit == 52, "held", hit);
    check(lock_count(3, from[3], LIF_L_DISCARD, &k, &hit) == 1 && k == held_k + 1, "discarded", k);
    check(lif_l_total(3, LIF_L_SLIP) == 0 && lif_l_state(3) == LIF_LOCK, "no slip at a good marker", 3);

    /* With the marker also bad, the held hit is the slip, decided one word later */
    from[3] = lif_l_events(3);
    frame = lock_marker_frame(3);
    lif_m_gen_corrupt(frame, 4);
    lif_m_gen_emulate_at(frame, 3, -64);
    lock_run(LIF_MARKER_WORDS);
    check(lock_count(3, from[3], LIF_L_HELD, &held_k, &hit) == 1, "held before a bad marker", 3);
    check(lock_count(3, from[3], LIF_L_SLIP, &k, &hit) == 1 && k == held_k + 1 && hit == 52,
          "slip to the held hit", k - held_k);
    check(lif_l_total(3, LIF_L_BAD) == 0, "a slip is no bad marker", lif_l_total(3, LIF_L_BAD));
    lock_run(3 * LIF_MARKER_WORDS);
    check(lif_l_state(3) == LIF_LOCK && lif_l_total(3, LIF_L_LOCK) == 2, "relocked", lif_l_state(3));

    /* One bit early at offset 0 is held in the word before; one word late is
     * found in the word after the bad marker */
    from[0] = lif_l_events(0);
    from[1] = lif_l_events(1);
    lif_c_slip(0, -1);
    lif_c_slip(1, 64);
    lock_run(LIF_MARKER_WORDS + 4);
    check(lock_count(0, from[0], LIF_L_HELD, &held_k, &hit) == 1 && hit == 63, "early bit held", hit);
    check(lock_count(0, from[0], LIF_L_SLIP, &k, &hit) == 1 && k == held_k + 1, "early bit slip", k);
    check(lock_count(1, from[1], LIF_L_SLIP, &k, &hit) == 1 && hit == 63, "late word slip", hit);
    check(lif_l_total(0, LIF_L_BAD) + lif_l_total(1, LIF_L_BAD) == 0, "slips are no bad markers", 0);
    for (int lane = 0; lane < 4; lane++)
        printf("lock: lane %d offset %d, %lld locks, %lld slips, %lld bad markers\n", lane,
               lif_l_offset(lane), lif_l_total(lane, LIF_L_LOCK), lif_l_total(lane, LIF_L_SLIP),
               lif_l_total(lane, LIF_L_BAD));
}

int main(void)
{
    check_scrambler();
    check_transmit();
    check_channel();
    check_lock();
    printf("%s: %d failures\n", failures ? "FAIL" : "model self-check passed", failures);
    return failures != 0;
}
