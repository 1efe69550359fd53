#!/usr/bin/env python3
# =============================================================================
# sx_enc_ref.py : reference encoder and superframe checker
# =============================================================================
"""Encoder and codeword checker written from the code definition alone."""

import os
import sys

import numpy as np

ROWS = 512
COLS = 1024
CODE_LEN = 1020
INFO_LO = 64
SBLK_ROWS = 32
SBLKS = 16
SF_WORDS = 2040
HALF_BITS = 128
OTU_ROW_HALVES = 255
INFO_HALVES = 239
ENC_DELAY = 3327
FIRST_FEC_WORD = 119
# Largest span from word 119 to word 2039 that is not late, from the
# interface specification
TX_LATE_SPAN = 2643


# -----------------------------------------------------------------------------
# Generators
# -----------------------------------------------------------------------------

def _gf_mul(left, right):
    product = 0
    while right:
        if right & 1:
            product ^= left
        right >>= 1
        left <<= 1
        if left & 0x400:
            left ^= 0x409
    return product


def _gf_pow(base, power):
    value = 1
    for _ in range(power):
        value = _gf_mul(value, base)
    return value


def minimal_poly(power):
    """Binary minimal polynomial of alpha^power as an integer."""
    roots = []
    root = _gf_pow(2, power)
    while root not in roots:
        roots.append(root)
        root = _gf_mul(root, root)
    coeffs = [1]
    for root in roots:
        shifted = [0] + coeffs
        scaled = [_gf_mul(c, root) for c in coeffs] + [0]
        coeffs = [a ^ b for a, b in zip(shifted, scaled)]
    assert all(c in (0, 1) for c in coeffs)
    return sum(c << i for i, c in enumerate(coeffs))


def _poly_mul(left, right):
    product = 0
    while right:
        if right & 1:
            product ^= left
        right >>= 1
        left <<= 1
    return product


def _reciprocal(poly):
    degree = poly.bit_length() - 1
    return sum(((poly >> i) & 1) << (degree - i) for i in range(degree + 1))


def generators():
    assert _gf_pow(2, 1023) == 1
    assert all(_gf_pow(2, 1023 // p) != 1 for p in (3, 11, 31))
    m1, m3, m5 = minimal_poly(1), minimal_poly(3), minimal_poly(5)
    g_hor = _poly_mul(_poly_mul(_poly_mul(m1, m3), m5), 0b111)
    g_slp = _poly_mul(_poly_mul(_poly_mul(_reciprocal(m1), _reciprocal(m3)),
                                _reciprocal(m5)), 0b101)
    assert g_hor.bit_length() == 33 and g_slp.bit_length() == 33
    return g_hor, g_slp


G_HOR, G_SLP = generators()


def xpow_mod(power, gen):
    """x^power mod gen as an integer, bit k = coefficient of x^k."""
    value = 1
    for _ in range(power):
        value <<= 1
        if value >> 32 & 1:
            value ^= gen
    return value


def rem_matrix(gen):
    """COLS x 32 bit matrix, row J = x^J mod gen."""
    mat = np.zeros((COLS, 32), dtype=np.uint8)
    value = 1
    for col in range(COLS):
        for bit in range(32):
            mat[col, bit] = (value >> bit) & 1
        value <<= 1
        if value >> 32 & 1:
            value ^= gen
    return mat


REM_HOR = rem_matrix(G_HOR)
REM_SLP = rem_matrix(G_SLP)


# -----------------------------------------------------------------------------
# Slope map
# -----------------------------------------------------------------------------

def slope_source_rows():
    """src[R, J] = horizontal row I whose bit (I, J) is slope bit (R, J)."""
    src = np.zeros((ROWS, COLS), dtype=np.int64)
    row = np.arange(ROWS)[:, None]
    col = np.arange(COLS)[None, :]
    slope_row = 32 * ((row // 32 - col // 64) % 16) + ((row - col - 1) % 32)
    src[slope_row, np.broadcast_to(col, (ROWS, COLS))] = np.broadcast_to(row, (ROWS, COLS))
    return src


SLOPE_SRC = slope_source_rows()
COL_INDEX = np.broadcast_to(np.arange(COLS), (ROWS, COLS))


def slope_array(bits):
    return bits[SLOPE_SRC, COL_INDEX]


# -----------------------------------------------------------------------------
# Extra-parity system
# -----------------------------------------------------------------------------

def mh_matrix():
    """mh[k, j] = bit k of x^(32+j) mod gH."""
    mh = np.zeros((32, 32), dtype=np.uint8)
    for col in range(32):
        value = xpow_mod(32 + col, G_HOR)
        for bit in range(32):
            mh[bit, col] = (value >> bit) & 1
    return mh


MH = mh_matrix()


def a_matrix():
    """A maps q (bit 32i+j = b(32b+i, 32+j)) to psum (bit 32r+k)."""
    amat = np.zeros((1024, 1024), dtype=np.uint8)
    for slope in range(SBLK_ROWS):
        for col in range(64):
            row = (slope + col + 1) % SBLK_ROWS
            if col >= 32:
                term = xpow_mod(col, G_SLP)
                for bit in range(32):
                    if (term >> bit) & 1:
                        amat[32 * slope + bit, 32 * row + col - 32] ^= 1
            else:
                # Bit col of P(row) is row col of MH times q(row).
                amat[32 * slope + col, 32 * row:32 * row + 32] ^= MH[col]
    return amat


def b_matrix(cache_dir):
    path = os.path.join(cache_dir, "sx_enc_ref_b.npy")
    if os.path.exists(path):
        return np.load(path)
    import galois  # pylint: disable=import-outside-toplevel
    amat = galois.GF(2)(a_matrix())
    bmat = np.array(np.linalg.inv(amat), dtype=np.uint8)
    np.save(path, bmat)
    return bmat


# -----------------------------------------------------------------------------
# Transmission order
# -----------------------------------------------------------------------------

def half_word_map():
    """Per half-word h: (column, first row, is_fec)."""
    cols = np.zeros(2 * SF_WORDS, dtype=np.int64)
    rows = np.zeros(2 * SF_WORDS, dtype=np.int64)
    fec = np.zeros(2 * SF_WORDS, dtype=bool)
    for half in range(2 * SF_WORDS):
        otu_row, pos = divmod(half, OTU_ROW_HALVES)
        if pos < INFO_HALVES:
            info = INFO_HALVES * otu_row + pos
            cols[half] = 1019 - info // 4
            rows[half] = 128 * (info % 4)
        else:
            field = pos - INFO_HALVES
            cols[half] = 63 - 4 * otu_row - field // 4
            rows[half] = 128 * (field % 4)
            fec[half] = True
    return cols, rows, fec


HALF_COL, HALF_ROW, HALF_FEC = half_word_map()


def words_to_halves(words):
    """words: list of 2040 ints -> (4080, 128) bits, index k = bit 127-k."""
    raw = b"".join(w.to_bytes(32, "big") for w in words)
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8))
    return bits.reshape(2 * SF_WORDS, HALF_BITS)


def halves_to_words(halves):
    packed = np.packbits(halves.reshape(-1)).tobytes()
    return [int.from_bytes(packed[32 * i:32 * i + 32], "big")
            for i in range(SF_WORDS)]


def halves_to_array(halves):
    bits = np.zeros((ROWS, COLS), dtype=np.uint8)
    for half in range(2 * SF_WORDS):
        row = HALF_ROW[half]
        bits[row:row + HALF_BITS, HALF_COL[half]] = halves[half]
    return bits


def array_to_fec_halves(bits, halves):
    out = halves.copy()
    for half in np.nonzero(HALF_FEC)[0]:
        row = HALF_ROW[half]
        out[half] = bits[row:row + HALF_BITS, HALF_COL[half]]
    return out


# -----------------------------------------------------------------------------
# Encoder
# -----------------------------------------------------------------------------

def encode(words, bmat):
    """Words of one superframe in, words with FEC fields set out."""
    halves = words_to_halves(words)
    bits = halves_to_array(halves)
    bits[:, :INFO_LO] = 0

    rem_hor = (bits.astype(np.int64) @ REM_HOR) % 2
    rem_slp = (slope_array(bits).astype(np.int64) @ REM_SLP) % 2

    for sblk in range(SBLKS):
        base = SBLK_ROWS * sblk
        psum = rem_slp[base:base + SBLK_ROWS].copy()
        for slope in range(SBLK_ROWS):
            for col in range(32):
                psum[slope, col] ^= rem_hor[base + (slope + col + 1) % 32, col]
        qvec = (bmat.astype(np.int64) @ psum.reshape(-1)) % 2
        qrows = qvec.reshape(SBLK_ROWS, 32)
        bits[base:base + SBLK_ROWS, 32:64] = qrows
        final = (rem_hor[base:base + SBLK_ROWS] +
                 (qrows.astype(np.int64) @ MH.T.astype(np.int64))) % 2
        bits[base:base + SBLK_ROWS, 0:32] = final

    return halves_to_words(array_to_fec_halves(bits, halves))


def zero_fill(words):
    halves = words_to_halves(words)
    halves[HALF_FEC] = 0
    return halves_to_words(halves)


# -----------------------------------------------------------------------------
# Syndrome words
# -----------------------------------------------------------------------------

def _syndrome_tables():
    tables = []
    for power in (1, 3, 5):
        step = _gf_pow(2, power)
        values = np.zeros(CODE_LEN, dtype=np.int64)
        value = 1
        for pos in range(CODE_LEN):
            values[pos] = value
            value = _gf_mul(value, step)
        tables.append(((values[:, None] >> np.arange(10)) & 1).astype(np.int64))
    return tables


SYN_TABLES = _syndrome_tables()


def _residue_table(extra):
    table = np.zeros((CODE_LEN, 2), dtype=np.int64)
    value = 1
    for pos in range(CODE_LEN):
        table[pos] = [value & 1, (value >> 1) & 1]
        value <<= 1
        if value & 4:
            value ^= extra
    return table


RES_HOR = _residue_table(0b111)
RES_SLP = _residue_table(0b101)


def syndrome_words(rows, residue):
    """rows: (n, 1020) bits in position order -> nonzero count."""
    parts = [(rows.astype(np.int64) @ table) % 2 for table in SYN_TABLES]
    parts.append((rows.astype(np.int64) @ residue) % 2)
    return np.concatenate(parts, axis=1)


def open_codewords(words):
    """Number of horizontal and slope rows whose syndrome word is nonzero."""
    bits = halves_to_array(words_to_halves(words))
    hor = syndrome_words(bits[:, :CODE_LEN], RES_HOR)
    slope = slope_array(bits)[:, :CODE_LEN]
    slp = syndrome_words(slope[:, ::-1], RES_SLP)
    return int(np.count_nonzero(hor.any(axis=1))), int(np.count_nonzero(slp.any(axis=1)))


# -----------------------------------------------------------------------------
# Run checker
# -----------------------------------------------------------------------------

def read_log(path):
    inputs, outputs, late = [], [], []
    with open(path, encoding="ascii") as log:
        for line in log:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "R":
                inputs, outputs, late = [], [], []
            elif fields[0] == "L":
                late.append(int(fields[1]))
            elif fields[0] == "I":
                inputs.append((int(fields[1]), int(fields[2]), int(fields[3]),
                               int(fields[4], 16)))
            elif fields[0] == "O":
                outputs.append((int(fields[1]), int(fields[2], 16)))
            else:
                raise ValueError(f"unparsed line: {line.strip()}")
    return inputs, outputs, late


def check_run(path, cache_dir):
    """Returns a list of failure messages for one simulation log."""
    bmat = b_matrix(cache_dir)
    inputs, outputs, late_seen = read_log(path)
    errors = []
    if not inputs:
        return ["no input words logged"]
    if len(inputs) != len(outputs):
        errors.append(f"{len(inputs)} words in, {len(outputs)} out")

    for (in_cycle, _, _, _), (out_cycle, _) in zip(inputs, outputs):
        if out_cycle - in_cycle != ENC_DELAY:
            errors.append(f"word in at {in_cycle} left at {out_cycle}")
            break

    expected = [word for _, _, _, word in inputs]
    sf_starts = [i for i, (_, sfs, _, _) in enumerate(inputs) if sfs]
    superframes = 0
    late_expected = []
    for start in sf_starts:
        if start + SF_WORDS > len(inputs):
            errors.append(f"superframe at word {start} incomplete")
            continue
        fec_en = inputs[start][2]
        first_fec_at = inputs[start + FIRST_FEC_WORD][0]
        late = inputs[start + SF_WORDS - 1][0] - first_fec_at > TX_LATE_SPAN
        if late:
            late_expected.append(first_fec_at + ENC_DELAY)
        block = expected[start:start + SF_WORDS]
        coded = encode(block, bmat) if fec_en and not late else zero_fill(block)
        expected[start:start + SF_WORDS] = coded
        superframes += 1
        if fec_en and not late:
            out_block = [word for _, word in outputs[start:start + SF_WORDS]]
            if len(out_block) == SF_WORDS:
                hor, slp = open_codewords(out_block)
                if hor or slp:
                    errors.append(f"superframe at word {start}: {hor} horizontal "
                                  f"and {slp} slope rows open")

    if late_seen != late_expected:
        errors.append(f"late events at {late_seen}, expected at {late_expected}")

    mismatches = [i for i, ((_, got), want) in enumerate(zip(outputs, expected))
                  if got != want]
    if mismatches:
        errors.append(f"{len(mismatches)} words differ, first at word {mismatches[0]}")
    if not errors:
        print(f"  {len(inputs)} words, {superframes} superframes checked, "
              f"{len(late_expected)} late")
    return errors


def main():
    if len(sys.argv) != 3:
        print("usage: sx_enc_ref.py LOG CACHE_DIR")
        return 2
    errors = check_run(sys.argv[1], sys.argv[2])
    for message in errors:
        print(f"  {message}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
