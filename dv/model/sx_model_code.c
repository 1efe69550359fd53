/* ============================================================================
 * sx_model_code.c : field, code, encoder and iterative decoder
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sx_model_int.h"

#define GF_POLY    0x409u
#define GF_MASK    0x3ffu
#define MAT_WORDS  16

/* ----------------------------------------------------------------------------
 * Tables
 * ---------------------------------------------------------------------------- */
static int      ready;
static uint32_t gf_exp_table[2 * SX_GF_ORDER];
static int      gf_log_table[1024];
static uint64_t generator[2];
static uint32_t x_mod[2][SX_COLS];
static uint32_t contrib_alpha[SX_GF_ORDER];
static uint16_t slope_of[SX_ROWS][SX_COLS];
static uint16_t hor_of[SX_ROWS][SX_COLS];
static int16_t  half_col[SX_SF_HALVES];
static int16_t  half_row[SX_SF_HALVES];
static uint64_t solve_b[1024][MAT_WORDS];

/* ----------------------------------------------------------------------------
 * GF(2^10)
 * ---------------------------------------------------------------------------- */
static void gf_setup(void)
{
    uint32_t value = 1;
    int i;

    for (i = 0; i < SX_GF_ORDER; i++) {
        gf_exp_table[i] = value;
        gf_exp_table[i + SX_GF_ORDER] = value;
        gf_log_table[value] = i;
        value <<= 1;
        if (value & 0x400u)
            value ^= GF_POLY;
    }
    gf_log_table[0] = -1;
}

static uint32_t gf_mul(uint32_t a, uint32_t b)
{
    if (a == 0 || b == 0)
        return 0;
    return gf_exp_table[gf_log_table[a] + gf_log_table[b]];
}

static uint32_t gf_div(uint32_t a, uint32_t b)
{
    if (a == 0)
        return 0;
    return gf_exp_table[(gf_log_table[a] - gf_log_table[b] + SX_GF_ORDER) % SX_GF_ORDER];
}

/* ----------------------------------------------------------------------------
 * Binary polynomials
 * ---------------------------------------------------------------------------- */
static uint64_t poly_mul(uint64_t a, uint64_t b)
{
    uint64_t product = 0;
    int i;

    for (i = 0; i < 64; i++)
        if ((b >> i) & 1)
            product ^= a << i;
    return product;
}

static int poly_degree(uint64_t a)
{
    int degree = -1;

    while (a) {
        degree++;
        a >>= 1;
    }
    return degree;
}

static uint64_t poly_reverse(uint64_t a)
{
    int degree = poly_degree(a);
    uint64_t reversed = 0;
    int i;

    for (i = 0; i <= degree; i++)
        if ((a >> i) & 1)
            reversed |= 1ull << (degree - i);
    return reversed;
}

/* Product of (x + a^c) over the cyclotomic coset of e, coefficients in GF(2) */
static uint64_t minimal_poly(int e)
{
    uint32_t coef[16];
    int coset[16];
    int size = 0;
    int c = e;
    uint64_t poly = 0;
    int i, k;

    do {
        coset[size++] = c;
        c = (2 * c) % SX_GF_ORDER;
    } while (c != e);

    memset(coef, 0, sizeof coef);
    coef[0] = 1;
    for (i = 0; i < size; i++) {
        uint32_t root = gf_exp_table[coset[i]];
        for (k = i + 1; k > 0; k--)
            coef[k] = coef[k - 1] ^ gf_mul(coef[k], root);
        coef[0] = gf_mul(coef[0], root);
    }
    for (k = 0; k <= size; k++) {
        if (coef[k] > 1) {
            fprintf(stderr, "sx_model: minimal polynomial of a^%d not binary\n", e);
            abort();
        }
        poly |= (uint64_t)coef[k] << k;
    }
    return poly;
}

static uint32_t poly_x_mod(int power, uint64_t g)
{
    int degree = poly_degree(g);
    uint64_t remainder = 1;
    int i;

    for (i = 0; i < power; i++) {
        remainder <<= 1;
        if ((remainder >> degree) & 1)
            remainder ^= g;
    }
    return (uint32_t)remainder;
}

/* ----------------------------------------------------------------------------
 * Code setup
 * ---------------------------------------------------------------------------- */
uint64_t sx_generator(int code)
{
    sx_code_setup();
    return generator[code & 1];
}

uint32_t sx_contrib_pos(int code, int position)
{
    uint32_t word;
    uint32_t residue;

    sx_code_setup();
    position %= SX_GF_ORDER;
    if (position < 0)
        position += SX_GF_ORDER;
    word = contrib_alpha[position];
    if (code & 1)
        residue = (position & 1) ? 2u : 1u;
    else
        residue = (position % 3 == 0) ? 1u : (position % 3 == 1) ? 2u : 3u;
    return word | (residue << 30);
}

uint32_t sx_contrib_col(int code, int column)
{
    if (code & 1)
        return sx_contrib_pos(1, 1019 - column);
    return sx_contrib_pos(0, column);
}

int sx_slope_row(int row, int column)
{
    int block = (((row >> 5) - (column >> 6)) % 16 + 16) % 16;
    int offset = ((row - column - 1) % 32 + 32) % 32;

    return 32 * block + offset;
}

int sx_hor_row(int slope_row, int column)
{
    int block = ((slope_row >> 5) + (column >> 6)) % 16;
    int offset = ((slope_row & 31) + column + 1) % 32;

    return 32 * block + offset;
}

static void layout_setup(void)
{
    int h;

    for (h = 0; h < SX_SF_HALVES; h++) {
        int otu_row = h / SX_OTU_HALVES;
        int place = h % SX_OTU_HALVES;

        if (place < SX_INFO_HALVES) {
            int n = SX_INFO_HALVES * otu_row + place;
            half_col[h] = (int16_t)(1019 - n / 4);
            half_row[h] = (int16_t)(128 * (n % 4));
        } else {
            int f = place - SX_INFO_HALVES;
            half_col[h] = (int16_t)(63 - 4 * otu_row - f / 4);
            half_row[h] = (int16_t)(128 * (f % 4));
        }
    }
}

/* A maps q to psum for one sub-block. Gauss-Jordan over GF(2) gives B. */
static void solver_setup(void)
{
    static uint64_t left[1024][MAT_WORDS];
    int i, j, k, c, row;

    memset(left, 0, sizeof left);
    memset(solve_b, 0, sizeof solve_b);

    for (i = 0; i < 32; i++) {
        for (j = 0; j < 32; j++) {
            int col = 32 * i + j;
            uint32_t slope_part = x_mod[SX_CODE_SLP][32 + j];
            uint32_t hor_part = x_mod[SX_CODE_HOR][32 + j];
            int r1 = (i - j - 1) & 31;

            for (k = 0; k < 32; k++) {
                if ((slope_part >> k) & 1)
                    left[32 * r1 + k][col >> 6] ^= 1ull << (col & 63);
                if ((hor_part >> k) & 1) {
                    int r2 = (i - k - 1) & 31;
                    left[32 * r2 + k][col >> 6] ^= 1ull << (col & 63);
                }
            }
        }
    }
    for (row = 0; row < 1024; row++)
        solve_b[row][row >> 6] = 1ull << (row & 63);

    for (c = 0; c < 1024; c++) {
        int pivot = -1;
        uint64_t mask = 1ull << (c & 63);

        for (row = c; row < 1024; row++)
            if (left[row][c >> 6] & mask) {
                pivot = row;
                break;
            }
        if (pivot < 0) {
            fprintf(stderr, "sx_model: extra-parity matrix A is singular at column %d\n", c);
            abort();
        }
        if (pivot != c) {
            uint64_t swap[MAT_WORDS];
            memcpy(swap, left[c], sizeof swap);
            memcpy(left[c], left[pivot], sizeof swap);
            memcpy(left[pivot], swap, sizeof swap);
            memcpy(swap, solve_b[c], sizeof swap);
            memcpy(solve_b[c], solve_b[pivot], sizeof swap);
            memcpy(solve_b[pivot], swap, sizeof swap);
        }
        for (row = 0; row < 1024; row++) {
            if (row != c && (left[row][c >> 6] & mask)) {
                for (k = 0; k < MAT_WORDS; k++) {
                    left[row][k] ^= left[c][k];
                    solve_b[row][k] ^= solve_b[c][k];
                }
            }
        }
    }
}

void sx_code_setup(void)
{
    uint64_t m1, m3, m5;
    int code, j, row, col;

    if (ready)
        return;

    gf_setup();

    m1 = minimal_poly(1);
    m3 = minimal_poly(3);
    m5 = minimal_poly(5);
    generator[SX_CODE_HOR] = poly_mul(poly_mul(poly_mul(m1, m3), m5), 0x7);
    generator[SX_CODE_SLP] = poly_mul(poly_mul(poly_mul(poly_reverse(m1), poly_reverse(m3)),
                                               poly_reverse(m5)), 0x5);

    for (code = 0; code < 2; code++)
        for (j = 0; j < SX_COLS; j++)
            x_mod[code][j] = poly_x_mod(j, generator[code]);

    for (j = 0; j < SX_GF_ORDER; j++)
        contrib_alpha[j] = gf_exp_table[j]
                         | (gf_exp_table[(3 * j) % SX_GF_ORDER] << 10)
                         | (gf_exp_table[(5 * j) % SX_GF_ORDER] << 20);

    for (row = 0; row < SX_ROWS; row++)
        for (col = 0; col < SX_COLS; col++) {
            slope_of[row][col] = (uint16_t)sx_slope_row(row, col);
            hor_of[row][col] = (uint16_t)sx_hor_row(row, col);
        }

    layout_setup();
    solver_setup();
    ready = 1;
}

/* ----------------------------------------------------------------------------
 * Decoding rule
 * ---------------------------------------------------------------------------- */
static uint32_t gf_pow(uint32_t a, int e)
{
    if (a == 0)
        return 0;
    return gf_exp_table[(gf_log_table[a] * e) % SX_GF_ORDER];
}

int sx_decode(int code, uint32_t syn, int *fail, int columns[3])
{
    uint32_t s1 = syn & GF_MASK;
    uint32_t s3 = (syn >> 10) & GF_MASK;
    uint32_t s5 = (syn >> 20) & GF_MASK;
    uint32_t residue = (syn >> 30) & 3u;
    uint32_t d, sigma2 = 0, sigma3 = 0;
    uint32_t found_residue = 0;
    int degree;
    int positions[3];
    int roots = 0;
    int i, k;

    sx_code_setup();
    *fail = 0;
    columns[0] = columns[1] = columns[2] = 0;

    /* Locator */
    d = gf_pow(s1, 3) ^ s3;
    if (s1 == 0 && s3 == 0 && s5 == 0) {
        degree = 0;
    } else if (d == 0) {
        if (s1 != 0 && s5 == gf_pow(s1, 5)) {
            degree = 1;
        } else {
            *fail = 1;
            return 0;
        }
    } else {
        sigma2 = gf_div(s5 ^ gf_mul(gf_pow(s1, 2), s3), d);
        sigma3 = d ^ gf_mul(s1, sigma2);
        degree = sigma3 ? 3 : 2;
    }

    /* Roots */
    if (degree == 1) {
        positions[0] = gf_log_table[s1];
        roots = 1;
    } else if (degree >= 2) {
        for (i = 0; i < SX_GF_ORDER && roots <= 3; i++) {
            uint32_t x = gf_exp_table[i];
            uint32_t value;

            if (degree == 3)
                value = gf_exp_table[(3 * i) % SX_GF_ORDER]
                      ^ gf_mul(s1, gf_exp_table[(2 * i) % SX_GF_ORDER])
                      ^ gf_mul(sigma2, x) ^ sigma3;
            else
                value = gf_exp_table[(2 * i) % SX_GF_ORDER] ^ gf_mul(s1, x) ^ sigma2;
            if (value == 0) {
                if (roots < 3)
                    positions[roots] = i;
                roots++;
            }
        }
        if (roots != degree) {
            *fail = 1;
            return 0;
        }
    }

    /* Shortened positions and residue */
    for (k = 0; k < roots; k++) {
        if (positions[k] >= SX_CODE_LEN) {
            *fail = 1;
            return 0;
        }
        found_residue ^= sx_contrib_pos(code, positions[k]) >> 30;
    }
    if (found_residue != residue) {
        *fail = 1;
        return 0;
    }

    /* Columns in increasing order */
    for (k = 0; k < roots; k++)
        columns[k] = (code & 1) ? 1019 - positions[k] : positions[k];
    for (i = 0; i < roots; i++)
        for (k = i + 1; k < roots; k++)
            if (columns[k] < columns[i]) {
                int swap = columns[i];
                columns[i] = columns[k];
                columns[k] = swap;
            }
    return roots;
}

/* ----------------------------------------------------------------------------
 * Superframe layout
 * ---------------------------------------------------------------------------- */
int sx_word_has_fec(int word)
{
    int h;

    for (h = 2 * word; h < 2 * word + 2; h++)
        if (h % SX_OTU_HALVES >= SX_INFO_HALVES)
            return 1;
    return 0;
}

void sx_array_from_words(sx_array_t *array, const uint32_t words[][SX_WORD_ELEMS])
{
    int h, k;

    sx_code_setup();
    memset(array, 0, sizeof *array);
    for (h = 0; h < SX_SF_HALVES; h++) {
        const uint32_t *word = words[h >> 1];
        int top = (h & 1) ? 127 : 255;
        int col = half_col[h];
        int row0 = half_row[h];

        for (k = 0; k < 128; k++) {
            int bit = top - k;
            array->bit[row0 + k][col] = (uint8_t)((word[bit >> 5] >> (bit & 31)) & 1);
        }
    }
}

void sx_array_to_words(const sx_array_t *array, uint32_t words[][SX_WORD_ELEMS])
{
    int h, k;

    sx_code_setup();
    memset(words, 0, sizeof(uint32_t) * SX_WORD_ELEMS * SX_SF_WORDS);
    for (h = 0; h < SX_SF_HALVES; h++) {
        uint32_t *word = words[h >> 1];
        int top = (h & 1) ? 127 : 255;
        int col = half_col[h];
        int row0 = half_row[h];

        for (k = 0; k < 128; k++) {
            int bit = top - k;
            if (array->bit[row0 + k][col])
                word[bit >> 5] |= 1u << (bit & 31);
        }
    }
}

void sx_syndromes(const sx_array_t *array, uint32_t *hor, uint32_t *slp)
{
    int row, col;

    sx_code_setup();
    memset(hor, 0, sizeof(uint32_t) * SX_ROWS);
    memset(slp, 0, sizeof(uint32_t) * SX_ROWS);
    for (row = 0; row < SX_ROWS; row++)
        for (col = 0; col < SX_CODE_LEN; col++)
            if (array->bit[row][col]) {
                hor[row] ^= sx_contrib_col(SX_CODE_HOR, col);
                slp[slope_of[row][col]] ^= sx_contrib_col(SX_CODE_SLP, col);
            }
}

/* ----------------------------------------------------------------------------
 * Encoder
 * ---------------------------------------------------------------------------- */
void sx_encode(sx_array_t *array)
{
    static uint32_t p_hor[SX_ROWS];
    static uint32_t p_slp[SX_ROWS];
    int row, col, block, r, j, u;

    sx_code_setup();

    /* Remainders over the information columns */
    memset(p_hor, 0, sizeof p_hor);
    memset(p_slp, 0, sizeof p_slp);
    for (row = 0; row < SX_ROWS; row++) {
        for (col = 0; col < 64; col++)
            array->bit[row][col] = 0;
        for (col = SX_CODE_LEN; col < SX_COLS; col++)
            array->bit[row][col] = 0;
        for (col = 64; col < SX_CODE_LEN; col++)
            if (array->bit[row][col]) {
                p_hor[row] ^= x_mod[SX_CODE_HOR][col];
                p_slp[slope_of[row][col]] ^= x_mod[SX_CODE_SLP][col];
            }
    }

    for (block = 0; block < 16; block++) {
        uint64_t psum[MAT_WORDS];
        uint32_t q[32];

        /* Partial slope syndromes */
        memset(psum, 0, sizeof psum);
        for (r = 0; r < 32; r++) {
            uint32_t value = p_slp[32 * block + r];
            for (j = 0; j < 32; j++)
                value ^= ((p_hor[32 * block + ((r + j + 1) & 31)] >> j) & 1u) << j;
            psum[r >> 1] |= (uint64_t)value << (32 * (r & 1));
        }

        /* Extra parity q = B psum */
        memset(q, 0, sizeof q);
        for (u = 0; u < 1024; u++) {
            uint64_t acc = 0;
            int k;
            for (k = 0; k < MAT_WORDS; k++)
                acc ^= solve_b[u][k] & psum[k];
            if (__builtin_parityll(acc))
                q[u >> 5] |= 1u << (u & 31);
        }

        /* Final parity P = pH + MH q */
        for (r = 0; r < 32; r++) {
            int I = 32 * block + r;
            uint32_t parity = p_hor[I];
            for (j = 0; j < 32; j++)
                if ((q[r] >> j) & 1) {
                    parity ^= x_mod[SX_CODE_HOR][32 + j];
                    array->bit[I][32 + j] = 1;
                }
            for (j = 0; j < 32; j++)
                array->bit[I][j] = (uint8_t)((parity >> j) & 1);
        }
    }
}

/* ----------------------------------------------------------------------------
 * Iterative decoder
 * ---------------------------------------------------------------------------- */
void sx_iterate(sx_array_t *array, int halves, int scan, sx_dec_stats_t *stats)
{
    static uint32_t syn[2][SX_ROWS];
    int half, row, k;

    sx_code_setup();
    sx_syndromes(array, syn[SX_CODE_HOR], syn[SX_CODE_SLP]);

    /* Own rows change only through their own corrections, so decoding rows
     * in order gives the same result as a snapshot at the half start. */
    for (half = 0; half < halves; half++) {
        int code = half & 1;

        for (row = 0; row < SX_ROWS; row++) {
            int columns[3];
            int fail;
            int count;

            if (syn[code][row] == 0)
                continue;
            count = sx_decode(code, syn[code][row], &fail, columns);
            for (k = 0; k < count; k++) {
                int col = columns[k];
                int hor = code ? hor_of[row][col] : row;
                int slp = code ? row : slope_of[row][col];

                if (array->bit[hor][col])
                    stats->ones[code]++;
                else
                    stats->zeros[code]++;
                array->bit[hor][col] ^= 1;
                syn[SX_CODE_HOR][hor] ^= sx_contrib_col(SX_CODE_HOR, col);
                syn[SX_CODE_SLP][slp] ^= sx_contrib_col(SX_CODE_SLP, col);
            }
        }
    }

    /* Final scan */
    if (!scan)
        return;
    for (row = 0; row < SX_ROWS; row++) {
        if (syn[SX_CODE_HOR][row])
            stats->uncorr[SX_CODE_HOR]++;
        if (syn[SX_CODE_SLP][row])
            stats->uncorr[SX_CODE_SLP]++;
    }
}
