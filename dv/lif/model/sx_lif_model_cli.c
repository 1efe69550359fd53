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

int main(void)
{
    check_scrambler();
    check_transmit();
    check_channel();
    printf("%s: %d failures\n", failures ? "FAIL" : "model self-check passed", failures);
    return failures != 0;
}
