# =============================================================================
# itr_ref.py : reference half-iteration schedule and superframe mapping
# =============================================================================

import numpy as np

ROWS = 512
CODE_LEN = 1020
POS_SHORT_LO = 1020
HOR = 0
SLP = 1

# -----------------------------------------------------------------------------
# GF(2^10), p(x) = x^10 + x^3 + 1
# -----------------------------------------------------------------------------

GF_ORDER = 1023
GF_EXP = np.zeros(2 * GF_ORDER, dtype=np.int64)
GF_LOG = np.zeros(GF_ORDER + 1, dtype=np.int64)
_x = 1
for _i in range(GF_ORDER):
    GF_EXP[_i] = _x
    GF_EXP[_i + GF_ORDER] = _x
    GF_LOG[_x] = _i
    _x <<= 1
    if _x & 0x400:
        _x ^= 0x409


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return int(GF_EXP[GF_LOG[a] + GF_LOG[b]])


def gf_inv(a):
    return int(GF_EXP[(GF_ORDER - GF_LOG[a]) % GF_ORDER])


def gf_pow_alpha(j):
    return int(GF_EXP[j % GF_ORDER])


ALL_X = np.arange(1, GF_ORDER + 1, dtype=np.int64)
ALL_LOG = GF_LOG[ALL_X]


def gf_mul_vec(c, logs):
    if c == 0:
        return np.zeros_like(logs)
    return GF_EXP[(GF_LOG[c] + logs) % GF_ORDER]


# -----------------------------------------------------------------------------
# Syndrome words
# -----------------------------------------------------------------------------


def residue(code, j):
    if code == HOR:
        return (0b01, 0b10, 0b11)[j % 3]
    return (0b01, 0b10)[j % 2]


def contrib(code, j):
    """Syndrome word of one bit at position j (bit 30 = x^0 of the residue)."""
    return (residue(code, j) << 30) | (gf_pow_alpha(5 * j) << 20) | \
        (gf_pow_alpha(3 * j) << 10) | gf_pow_alpha(j)


def position(code, col):
    return col if code == HOR else 1019 - col


def decode(code, syn):
    """Columns to correct, or None when the word fails (code definition 7)."""
    s1 = syn & 0x3FF
    s3 = (syn >> 10) & 0x3FF
    s5 = (syn >> 20) & 0x3FF
    res = (syn >> 30) & 3
    if s1 == 0 and s3 == 0 and s5 == 0:
        return [] if res == 0 else None
    s1_2 = gf_mul(s1, s1)
    d = gf_mul(s1_2, s1) ^ s3
    if d == 0:
        if s1 != 0 and s5 == gf_mul(gf_mul(s1_2, s1_2), s1):
            nu, coef = 1, [s1]
        else:
            return None
    else:
        sg2 = gf_mul(s5 ^ gf_mul(s1_2, s3), gf_inv(d))
        sg3 = d ^ gf_mul(s1, sg2)
        if sg3 != 0:
            nu, coef = 3, [s1, sg2, sg3]
        else:
            nu, coef = 2, [s1, sg2]
    # Evaluate x^nu + c1 x^(nu-1) + ... over every nonzero element
    val = GF_EXP[(nu * ALL_LOG) % GF_ORDER].copy()
    for power, c in zip(range(nu - 1, -1, -1), coef):
        val ^= gf_mul_vec(c, (power * ALL_LOG) % GF_ORDER) if power else \
            np.full_like(val, c)
    roots = [int(v) for v in ALL_LOG[val == 0]]
    if len(roots) != nu:
        return None
    if any(j >= POS_SHORT_LO for j in roots):
        return None
    rsum = 0
    for j in roots:
        rsum ^= residue(code, j)
    if rsum != res:
        return None
    cols = sorted(j if code == HOR else 1019 - j for j in roots)
    return cols


# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------


# With fewer rows than 512 the sub-blocks wrap modulo rows / 32, and bit k of
# a field in transmission order is row k mod rows of column k / rows.


def slope_row(i, j, rows=ROWS):
    return 32 * (((i // 32) - (j // 64)) % (rows // 32)) + ((i - j - 1) % 32)


def hor_row(r, j, rows=ROWS):
    return 32 * (((r // 32) + (j // 64)) % (rows // 32)) + (((r % 32) + j + 1) % 32)


def data_address(i, j, rows=ROWS):
    """(word, bit) of array bit (I, J), code definition section 4."""
    if j >= 64:
        k = rows * (1019 - j) + i
        r, p = divmod(k // 128, 239)
        h = 255 * r + p
    else:
        k = rows * (63 - j) + i
        r, f = divmod(k // 128, 16)
        h = 255 * r + 239 + f
    return h // 2, 255 - 128 * (h % 2) - (k % 128)


def array_bit(word, bit, rows=ROWS):
    """(I, J) of a superframe word and bit, the inverse of data_address."""
    if bit >= 128:
        h, low = 2 * word, 255 - bit
    else:
        h, low = 2 * word + 1, 127 - bit
    r, p = divmod(h, 255)
    if p < 239:
        k = 128 * (239 * r + p) + low
        return k % rows, 1019 - k // rows
    k = 128 * (16 * r + p - 239) + low
    return k % rows, 63 - k // rows


def flip_queue(word):
    return 2 * (word >> 7) + (word & 1)


# -----------------------------------------------------------------------------
# Superframes as error patterns
# -----------------------------------------------------------------------------


def syndromes(errors, rows=ROWS):
    """Both syndrome tables of an error pattern given as a set of (I, J)."""
    hor = [0] * rows
    slp = [0] * rows
    for i, j in errors:
        hor[i] ^= contrib(HOR, j)
        slp[slope_row(i, j, rows)] ^= contrib(SLP, 1019 - j)
    return hor, slp


def random_errors(rng, ber, rows=ROWS):
    count = rng.binomial(rows * CODE_LEN, ber)
    flat = rng.choice(rows * CODE_LEN, size=count, replace=False)
    return {(int(f) // CODE_LEN, int(f) % CODE_LEN) for f in flat}


def run_schedule(errors, iterations, halves=None, rows=ROWS):
    """Half-iterations of code definition section 8 without refusals."""
    hor, slp = syndromes(errors, rows)
    syn = [hor, slp]
    residual = set(errors)
    flips = []
    if halves is None:
        halves = 2 * iterations
    for half in range(halves):
        code = half % 2
        snapshot = list(syn[code])
        for row in range(rows):
            if snapshot[row] == 0:
                continue
            cols = decode(code, snapshot[row])
            if not cols:
                continue
            for j in cols:
                i = row if code == HOR else hor_row(row, j, rows)
                r = slope_row(i, j, rows)
                syn[HOR][i] ^= contrib(HOR, j)
                syn[SLP][r] ^= contrib(SLP, 1019 - j)
                residual ^= {(i, j)}
                word, bit = data_address(i, j, rows)
                flips.append((word, bit, code))
    scan = (sum(1 for s in syn[HOR] if s), sum(1 for s in syn[SLP] if s))
    return syn, flips, scan, residual


# -----------------------------------------------------------------------------
# Read-out deadline rule, in edges at line_rx
# -----------------------------------------------------------------------------

RX_DEADLINE = 4736
RX_FLUSH = 4734
RX_START_TAIL = 160
RX_START_LAT = 4
SCAN_CYCLES = 48

# Half-iteration drain by DEC_ENGINES, SX_HALF_DRAIN_TABLE of sx_params.vh
HALF_DRAIN = {2: 64, 3: 64, 4: 64, 5: 64, 6: 66, 7: 70, 8: 76}


def half_cycles(engines, rows=ROWS):
    return -(-rows // engines) + HALF_DRAIN[engines]


def port_schedule(t0, t2039, t_end, iterations, engines, rows=ROWS):
    """None when the superframe is flushed, otherwise (halves run, scan run)."""
    if t_end >= t0 + RX_FLUSH:
        return None
    t_start = max(t2039 + RX_START_TAIL, t_end + RX_START_LAT)
    left = max(0, t0 + RX_DEADLINE - t_start)
    half = half_cycles(engines, rows)
    halves = min(2 * iterations, left // half)
    return halves, left - halves * half >= SCAN_CYCLES
