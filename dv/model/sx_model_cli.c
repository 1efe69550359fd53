/* ============================================================================
 * sx_model_cli.c : command line front end and self-test of the model
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sx_model.h"
#include "sx_model_int.h"

#define SELF_SEED_SRC  0x5358534643000001ll
#define SELF_SEED_BSC  0x5358534643000002ll

typedef uint32_t word_t[SX_WORD_ELEMS];

static void print_word(const uint32_t *word)
{
    int i;

    for (i = SX_WORD_ELEMS - 1; i >= 0; i--)
        printf("%08x", word[i]);
    printf("\n");
}

static int usage(void)
{
    fprintf(stderr,
            "usage: sx_model_cli gen\n"
            "       sx_model_cli batch            (d CODE SYN | c CODE COLUMN | r ROW COLUMN on stdin)\n"
            "       sx_model_cli encode SEED N    (N transmit superframes, one word a line)\n"
            "       sx_model_cli selftest N BER [ITERATIONS]\n"
            "       sx_model_cli core N BER [ITERATIONS]\n"
            "       sx_model_cli framing [N]\n"
            "       sx_model_cli curve [N] [ITERATIONS]\n");
    return 2;
}

/* ----------------------------------------------------------------------------
 * Generators and single words
 * ---------------------------------------------------------------------------- */
static int cmd_gen(void)
{
    svBitVecVal poly[2];
    int code;

    for (code = 0; code < 2; code++) {
        sx_m_generator(code, poly);
        printf("%s %x%08x\n", code ? "gS" : "gH", poly[1], poly[0]);
    }
    return 0;
}

static int cmd_batch(void)
{
    char line[256];

    while (fgets(line, sizeof line, stdin)) {
        char op;
        unsigned long a, b;

        if (sscanf(line, " %c %lx %lx", &op, &a, &b) != 3) {
            if (line[0] == '\n' || line[0] == '\0')
                continue;
            fprintf(stderr, "sx_model_cli: bad line: %s", line);
            return 1;
        }
        if (op == 'd') {
            int fail, p0, p1, p2;
            int count = sx_m_decode_word((int)a, (int)(uint32_t)b, &fail, &p0, &p1, &p2);
            printf("%d %d %d %d %d\n", count, fail, p0, p1, p2);
        } else if (op == 'c') {
            printf("%08x\n", (uint32_t)sx_m_contrib((int)a, (int)b));
        } else if (op == 'r') {
            printf("%d\n", sx_m_slope_row((int)a, (int)b));
        } else {
            fprintf(stderr, "sx_model_cli: bad op: %s", line);
            return 1;
        }
        fflush(stdout);
    }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Transmit superframes
 * ---------------------------------------------------------------------------- */
static int cmd_encode(long long seed, int superframes)
{
    word_t word;
    int total = superframes * SX_SF_WORDS;
    int pushed, popped = 0;
    int sof;

    sx_m_init(4);
    sx_m_src_seed(seed);
    for (pushed = 0; pushed < total; pushed++) {
        sx_m_src_word(word, &sof);
        sx_m_tx_push(word, sof, 1);
        while (sx_m_tx_pop(word)) {
            print_word(word);
            popped++;
        }
    }
    if (popped != total) {
        fprintf(stderr, "sx_model_cli: %d of %d words left the transmit path\n", popped, total);
        return 1;
    }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Self-test: source, framer and encoder, channel, aligner and decoder
 * ---------------------------------------------------------------------------- */
static int count_bit_errors(const uint32_t *a, const uint32_t *b)
{
    int errors = 0;
    int i;

    for (i = 0; i < SX_WORD_ELEMS; i++)
        errors += __builtin_popcount(a[i] ^ b[i]);
    return errors;
}

static int cmd_selftest(int superframes, double ber, int iterations)
{
    int total = (superframes + 1) * SX_SF_WORDS + SX_FRAME_WORDS;
    word_t *sent = (word_t *)calloc((size_t)total, sizeof(word_t));
    word_t word;
    long long channel_errors = 0;
    long long residual = 0;
    int clean = 0, dirty = 0, checked = 0;
    int rx_words = 0;
    int tx_words = 0;
    int sf_errors = 0;
    int sf_index = -1;
    int pushed, sof, k;
    int passed = 0, failed = 0;

    if (!sent)
        return 1;
    sx_m_init(iterations);
    sx_m_src_seed(SELF_SEED_SRC);
    sx_m_bsc_seed(SELF_SEED_BSC);

    for (pushed = 0; pushed < total; pushed++) {
        sx_m_src_word(word, &sof);
        sx_m_tx_push(word, sof, 1);
        while (sx_m_tx_pop(word)) {
            memcpy(sent[tx_words++], word, sizeof word);
            channel_errors += sx_m_bsc_word(word, ber);
            sx_m_rx_push(word, 0, 2569);
        }
        while (sx_m_rx_pop(word, &sof)) {
            /* With offset 0 the aligner gives line word k-1 at word k */
            if (sof && (rx_words - 1) % SX_SF_WORDS == 0) {
                if (sf_index >= 0) {
                    checked++;
                    residual += sf_errors;
                    if (sf_errors)
                        dirty++;
                    else
                        clean++;
                }
                sf_index = (rx_words - 1) / SX_SF_WORDS;
                sf_errors = 0;
            }
            if (sf_index >= 0 && rx_words >= 1 && rx_words - 1 < (sf_index + 1) * SX_SF_WORDS)
                sf_errors += count_bit_errors(word, sent[rx_words - 1]);
            rx_words++;
        }
    }
    if (sf_index >= 0) {
        checked++;
        residual += sf_errors;
        if (sf_errors)
            dirty++;
        else
            clean++;
    }

    printf("superframes decoded   %lld\n", sx_m_counter(SX_CNT_DECODED));
    printf("superframes flushed   %lld\n", sx_m_counter(SX_CNT_FLUSHED));
    printf("superframes checked   %d\n", checked);
    printf("channel bit errors    %lld (ber %.2e)\n", channel_errors,
           (double)channel_errors / ((double)tx_words * 256.0));
    printf("corrected h ones      %lld\n", sx_m_counter(SX_CNT_H_ONES));
    printf("corrected h zeros     %lld\n", sx_m_counter(SX_CNT_H_ZEROS));
    printf("corrected s ones      %lld\n", sx_m_counter(SX_CNT_S_ONES));
    printf("corrected s zeros     %lld\n", sx_m_counter(SX_CNT_S_ZEROS));
    printf("uncorrectable h rows  %lld\n", sx_m_counter(SX_CNT_H_UNCORR));
    printf("uncorrectable s rows  %lld\n", sx_m_counter(SX_CNT_S_UNCORR));
    printf("residual bit errors   %lld\n", residual);
    printf("clean superframes     %d of %d\n", clean, checked);

    /* Checks */
    k = sx_m_counter(SX_CNT_DECODED) == superframes;
    passed += k;
    failed += !k;
    if (!k)
        fprintf(stderr, "FAIL decoded %lld superframes, expected %d\n",
                sx_m_counter(SX_CNT_DECODED), superframes);
    k = checked == superframes && sx_m_counter(SX_CNT_FLUSHED) == 0;
    passed += k;
    failed += !k;
    if (!k)
        fprintf(stderr, "FAIL checked %d superframes, expected %d without flush\n", checked, superframes);
    k = ber > 1.5e-3 || dirty * 10 <= checked;
    passed += k;
    failed += !k;
    if (!k)
        fprintf(stderr, "FAIL %d of %d superframes kept errors\n", dirty, checked);
    k = ber > 0.0 || (residual == 0 && sx_m_counter(SX_CNT_H_ONES) + sx_m_counter(SX_CNT_H_ZEROS) == 0);
    passed += k;
    failed += !k;
    if (!k)
        fprintf(stderr, "FAIL clean channel gave corrections or residual errors\n");

    free(sent);
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}

/* Core path with encoded superframes and direct channel errors */
static int cmd_core(int superframes, double ber, int iterations)
{
    static word_t sent[SX_SF_WORDS];
    word_t word;
    int passed = 0, failed = 0;
    int n, w, sof;

    sx_m_init(iterations);
    sx_m_src_seed(SELF_SEED_SRC);
    sx_m_bsc_seed(SELF_SEED_BSC);
    for (n = 0; n < superframes; n++) {
        int popped = 0;
        long long errors = 0;

        for (w = 0; w < SX_SF_WORDS; w++) {
            sx_m_src_word(word, &sof);
            sx_m_tx_push(word, sof, 1);
        }
        for (w = 0; w < SX_SF_WORDS; w++) {
            if (!sx_m_tx_pop(sent[w]))
                break;
            memcpy(word, sent[w], sizeof word);
            sx_m_bsc_word(word, ber);
            sx_m_core_push(word);
        }
        sx_m_core_decode(1);
        while (sx_m_core_pop(word)) {
            errors += count_bit_errors(word, sent[popped]);
            popped++;
        }
        if (popped == SX_SF_WORDS && errors == 0) {
            passed++;
        } else {
            failed++;
            fprintf(stderr, "superframe %d: %d words, %lld residual bit errors\n", n, popped, errors);
        }
    }
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}

/* ----------------------------------------------------------------------------
 * Framing scenarios on a byte stream
 * ---------------------------------------------------------------------------- */
typedef struct {
    const char *name;
    int         shift;
    int         slip_word;
    int         fas_in_payload;
    int         bypass_every;
    int         sof_glitch;
    double      ber;
} scenario_t;

static int word_get_byte(const uint32_t *word, int index)
{
    return (int)((word[7 - index / 4] >> (24 - 8 * (index & 3))) & 0xffu);
}

static void word_put_byte(uint32_t *word, int index, int value)
{
    int element = 7 - index / 4;
    int shift = 24 - 8 * (index & 3);

    word[element] = (word[element] & ~(0xffu << shift)) | ((uint32_t)value << shift);
}

static int run_scenario(const scenario_t *sc, int superframes, int *passed, int *failed)
{
    int total = (superframes + 1) * SX_SF_WORDS + SX_FRAME_WORDS;
    word_t *sent = (word_t *)calloc((size_t)total + 8, sizeof(word_t));
    word_t *line = (word_t *)calloc((size_t)total + 8, sizeof(word_t));
    word_t *out = (word_t *)calloc((size_t)total + 8, sizeof(word_t));
    uint8_t *out_sof = (uint8_t *)calloc((size_t)total + 8, 1);
    uint8_t *bytes = (uint8_t *)calloc((size_t)(total + 8) * 32, 1);
    word_t word;
    int sent_words = 0, line_words, out_words = 0;
    int byte_count, i, k, sof;
    int starts = 0, exact = 0, bypassed = 0;
    int ok;

    if (!sent || !line || !out || !out_sof || !bytes)
        abort();

    sx_m_init(4);
    sx_m_src_seed(SELF_SEED_SRC);
    sx_m_bsc_seed(SELF_SEED_BSC);

    /* Transmit */
    for (i = 0; i < total; i++) {
        int sf = i / SX_SF_WORDS;
        int ctrl = 1;

        sx_m_src_word(word, &sof);
        if (sc->fas_in_payload && i % 97 == 40) {
            for (k = 0; k < 6; k++)
                word_put_byte(word, 9 + k, k < 3 ? 0xf6 : 0x28);
        }
        if (sc->sof_glitch && i == 3 * SX_FRAME_WORDS + 17)
            sof = 1;
        if (sc->bypass_every && sf % sc->bypass_every == 1)
            ctrl |= 2;
        sx_m_tx_push(word, sof, ctrl);
        while (sx_m_tx_pop(sent[sent_words]))
            sent_words++;
    }

    /* Channel on the byte stream: errors, offset and one slip */
    byte_count = 0;
    for (i = 0; i < sent_words; i++) {
        memcpy(word, sent[i], sizeof word);
        sx_m_bsc_word(word, sc->ber);
        if (i == 0)
            for (k = 0; k < sc->shift; k++)
                bytes[byte_count++] = 0x5a;
        for (k = 0; k < 32; k++) {
            if (i == sc->slip_word && k == 5)
                continue;
            bytes[byte_count++] = (uint8_t)word_get_byte(word, k);
        }
    }
    line_words = byte_count / 32;
    for (i = 0; i < line_words; i++)
        for (k = 0; k < 32; k++)
            word_put_byte(line[i], k, bytes[32 * i + k]);

    /* Receive */
    for (i = 0; i < line_words; i++) {
        int ctrl = 1;
        if (sc->bypass_every && (i / SX_SF_WORDS) % sc->bypass_every == 1)
            ctrl |= 2;
        sx_m_rx_push(line[i], ctrl, 2569);
        while (sx_m_rx_pop(out[out_words], &sof))
            out_sof[out_words++] = (uint8_t)sof;
    }

    /* Every superframe start that leaves the receiver is matched in the
     * transmitted stream by its first word. */
    for (i = 0; i + SX_SF_WORDS <= out_words; i++) {
        int t, same;

        if (!out_sof[i] || (word_get_byte(out[i], 6) & 3) != 0)
            continue;
        starts++;
        for (t = 0; t < sent_words; t++)
            if (!memcmp(sent[t], out[i], sizeof word))
                break;
        same = t + SX_SF_WORDS <= sent_words;
        for (k = 0; same && k < SX_SF_WORDS; k++)
            same = !memcmp(sent[t + k], out[i + k], sizeof word);
        if (same)
            exact++;
        else if (sc->bypass_every && (t / SX_SF_WORDS) % sc->bypass_every == 1)
            bypassed++;
        i += SX_SF_WORDS - 1;
    }

    printf("%-14s line %6d words, out %6d, starts %3d, exact %3d, decoded %3lld, flushed %3lld, "
           "status %x, alarms %03x\n",
           sc->name, line_words, out_words, starts, exact, sx_m_counter(SX_CNT_DECODED),
           sx_m_counter(SX_CNT_FLUSHED), sx_m_rx_status(), sx_m_alarm());

    /* Expectations */
    if (sc->slip_word >= 0)
        ok = sx_m_counter(SX_CNT_FLUSHED) >= 1 && exact == sx_m_counter(SX_CNT_DECODED)
          && exact >= superframes - 4 && (sx_m_alarm() & (SX_ALM_SLIP | SX_ALM_OOF | SX_ALM_FLUSH)) ==
                                         (SX_ALM_SLIP | SX_ALM_OOF | SX_ALM_FLUSH);
    else if (sc->bypass_every)
        ok = sx_m_counter(SX_CNT_FLUSHED) == 0 && starts == superframes && bypassed >= 1
          && exact + bypassed == superframes && exact == sx_m_counter(SX_CNT_DECODED);
    else
        ok = sx_m_counter(SX_CNT_FLUSHED) == 0 && starts == superframes && exact == superframes
          && sx_m_counter(SX_CNT_DECODED) == superframes && (sx_m_alarm() & SX_ALM_SLIP) == 0;
    if (sc->sof_glitch)
        ok = ok && (sx_m_alarm() & SX_ALM_TX_SOF) != 0;
    else
        ok = ok && (sx_m_alarm() & SX_ALM_TX_SOF) == 0;
    if (ok) {
        (*passed)++;
    } else {
        (*failed)++;
        printf("FAIL %s\n", sc->name);
    }

    free(sent);
    free(line);
    free(out);
    free(out_sof);
    free(bytes);
    return ok;
}

/* FEC enable per superframe, and words ahead of the first sof */
static int check_tx_fields(void)
{
    static word_t sent[3 * SX_SF_WORDS + 64];
    word_t word;
    word_t lead;
    int count = 0;
    int i, w, sof;
    int zero_off = 1, nonzero_on = 1, lead_same;

    sx_m_init(4);
    sx_m_src_seed(SELF_SEED_SRC);
    for (i = 0; i < 64; i++) {
        sx_m_src_word(word, &sof);
        if (i == 0)
            memcpy(lead, word, sizeof word);
        sx_m_tx_push(word, 0, 1);
    }
    sx_m_src_seed(SELF_SEED_SRC + 1);
    for (i = 0; i < 3 * SX_SF_WORDS; i++) {
        sx_m_src_word(word, &sof);
        sx_m_tx_push(word, sof, (i / SX_SF_WORDS) % 2 ? 0 : 1);
    }
    while (count < 3 * SX_SF_WORDS + 64 && sx_m_tx_pop(sent[count]))
        count++;
    lead_same = !memcmp(sent[0], lead, sizeof lead);

    for (w = 0; w < 3 * SX_SF_WORDS; w++) {
        const uint32_t *out = sent[64 + w];
        int h;

        for (h = 2 * (w % SX_SF_WORDS); h < 2 * (w % SX_SF_WORDS) + 2; h++) {
            int base = (h & 1) ? 0 : 4;
            int any = out[base] | out[base + 1] | out[base + 2] | out[base + 3];

            if (h % SX_OTU_HALVES < SX_INFO_HALVES)
                continue;
            if ((w / SX_SF_WORDS) % 2)
                zero_off &= !any;
            else
                nonzero_on &= any != 0;
        }
    }
    printf("%-14s words %d, lead unchanged %d, fec off zero %d, fec on set %d, status %x\n",
           "tx fields", count, lead_same, zero_off, nonzero_on, sx_m_tx_status());
    return count == 3 * SX_SF_WORDS + 64 && lead_same && zero_off && nonzero_on
        && (sx_m_tx_status() & 8) != 0;
}

/* LOF after LOF_FRAMES frame periods out of frame, cleared after as many in frame */
static int check_lof(void)
{
    const int lof_frames = 3;
    const int window = lof_frames * SX_FRAME_WORDS;
    word_t word;
    int i, sof;
    int rise = -1, fall = -1, in_frame = -1;
    int pushed = 0;

    sx_m_init(4);
    sx_m_src_seed(SELF_SEED_SRC);
    for (i = 0; i < 2 * window; i++) {
        sx_m_src_word(word, &sof);
        sx_m_rx_push(word, 0, lof_frames);
        if (rise < 0 && (sx_m_rx_status() & 2))
            rise = i;
    }
    for (i = 0; i < 4 * window; i++) {
        sx_m_src_word(word, &sof);
        sx_m_tx_push(word, sof, 1);
        while (sx_m_tx_pop(word)) {
            sx_m_rx_push(word, 0, lof_frames);
            if (in_frame < 0 && !(sx_m_rx_status() & 1))
                in_frame = pushed;
            if (fall < 0 && rise >= 0 && !(sx_m_rx_status() & 2))
                fall = pushed;
            pushed++;
        }
    }
    printf("%-14s rise at word %d, in frame at %d, clear at %d\n", "lof", rise, in_frame, fall);
    return rise == window - 1 && in_frame >= 0 && fall == in_frame + window - 1;
}

static int cmd_framing(int superframes)
{
    static const scenario_t scenarios[] = {
        {"aligned",       0, -1, 0, 0, 0, 1e-4},
        {"offset 1",      1, -1, 0, 0, 0, 1e-4},
        {"offset 17",    17, -1, 0, 0, 0, 1e-4},
        {"offset 31",    31, -1, 0, 0, 0, 1e-3},
        {"fas payload",   5, -1, 1, 0, 0, 1e-4},
        {"bypass",        3, -1, 0, 2, 0, 1e-4},
        {"sof glitch",    0, -1, 0, 0, 1, 0.0},
        {"slip frame 1", 20, 2040 * 3 + 600, 0, 0, 0, 1e-4},
        {"slip frame 3",  9, 2040 * 4 + 1700, 0, 0, 0, 1e-4},
    };
    int passed = 0, failed = 0;
    size_t n;

    for (n = 0; n < sizeof scenarios / sizeof scenarios[0]; n++)
        run_scenario(&scenarios[n], superframes, &passed, &failed);
    if (check_tx_fields())
        passed++;
    else
        failed++;
    if (check_lof())
        passed++;
    else
        failed++;
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}

/* ----------------------------------------------------------------------------
 * BER curve through the full model
 * ---------------------------------------------------------------------------- */
static int cmd_curve(int superframes, int iterations)
{
    static const double points[] = {1e-4, 5e-4, 1e-3, 2e-3, 3e-3, 4e-3};
    size_t n;

    printf("%-10s %-12s %-12s %-12s\n", "ber", "superframes", "clean", "residual");
    for (n = 0; n < sizeof points / sizeof points[0]; n++) {
        static word_t sent[SX_SF_WORDS];
        word_t word;
        long long residual = 0;
        int clean = 0;
        int s, w, sof;

        sx_m_init(iterations);
        sx_m_src_seed(SELF_SEED_SRC);
        sx_m_bsc_seed(SELF_SEED_BSC);
        for (s = 0; s < superframes; s++) {
            long long errors = 0;
            for (w = 0; w < SX_SF_WORDS; w++) {
                sx_m_src_word(word, &sof);
                sx_m_tx_push(word, sof, 1);
            }
            for (w = 0; w < SX_SF_WORDS && sx_m_tx_pop(sent[w]); w++) {
                memcpy(word, sent[w], sizeof word);
                sx_m_bsc_word(word, points[n]);
                sx_m_core_push(word);
            }
            sx_m_core_decode(1);
            for (w = 0; sx_m_core_pop(word); w++)
                errors += count_bit_errors(word, sent[w]);
            residual += errors;
            clean += errors == 0;
        }
        printf("%-10.1e %-12d %-12d %-12lld\n", points[n], superframes, clean, residual);
    }
    return 0;
}

int main(int argc, char **argv)
{
    if (argc < 2)
        return usage();
    if (!strcmp(argv[1], "gen"))
        return cmd_gen();
    if (!strcmp(argv[1], "batch"))
        return cmd_batch();
    if (!strcmp(argv[1], "encode") && argc == 4)
        return cmd_encode(strtoll(argv[2], NULL, 0), atoi(argv[3]));
    if (!strcmp(argv[1], "selftest") && argc >= 4)
        return cmd_selftest(atoi(argv[2]), atof(argv[3]), argc > 4 ? atoi(argv[4]) : 4);
    if (!strcmp(argv[1], "framing"))
        return cmd_framing(argc > 2 ? atoi(argv[2]) : 10);
    if (!strcmp(argv[1], "curve"))
        return cmd_curve(argc > 2 ? atoi(argv[2]) : 20, argc > 3 ? atoi(argv[3]) : 4);
    if (!strcmp(argv[1], "core") && argc >= 4)
        return cmd_core(atoi(argv[2]), atof(argv[3]), argc > 4 ? atoi(argv[4]) : 4);
    return usage();
}
