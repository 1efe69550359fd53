#!/usr/bin/env python3
# =============================================================================
# ilvsyn_ref.py : superframe stimulus and expected syndromes
# =============================================================================
"""Writes the word stream of one ilvsyn test and the expected syndrome or
remainder words, computed from the code definition with galois."""

import argparse
import functools
import os

import galois
import numpy as np

ROWS = 512
COLS = 1024
CODE_LEN = 1020
SF_WORDS = 2040
HALVES = 4080
OTU_ROW_HALVES = 255
INFO_HALVES = 239

GF2 = galois.GF(2)
GF = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
ALPHA = GF.primitive_element

# -----------------------------------------------------------------------------
# Tests: seed, superframe count, decision per superframe, outside words
# -----------------------------------------------------------------------------

TESTS = {
    "full":      dict(seed=0x5EED0001, ok=[1, 1, 0, 1], gap_words=0, ones=None),
    "gear":      dict(seed=0x5EED0002, ok=[1, 0, 1], gap_words=0, ones=None),
    "gaps":      dict(seed=0x5EED0003, ok=[1, 1, 1], gap_words=37, ones=None),
    "random":    dict(seed=0x5EED0004, ok=[0, 1, 1], gap_words=5, ones=None),
    "fill":      dict(seed=0x5EED0005, ok=[1, 1, 1], gap_words=0, ones=0),
    "reset":     dict(seed=0x5EED0006, ok=[1, 1, 1, 1], gap_words=2, ones=None, cut=(1, 1000)),
    "rem_full":  dict(seed=0x5EED0011, ok=[1, 1, 1], gap_words=0, ones=None),
    "rem_gear":  dict(seed=0x5EED0012, ok=[1, 1], gap_words=3, ones=None),
}

# -----------------------------------------------------------------------------
# Code definition
# -----------------------------------------------------------------------------


def reciprocal(poly):
    return galois.Poly(poly.coeffs[::-1], field=GF2)


def minimal_poly(power):
    """Smallest binary polynomial with root alpha^power, by elimination."""
    basis = {}
    for degree in range(11):
        value = int(ALPHA**(power * degree))
        combo = 1 << degree
        while value:
            top = value.bit_length() - 1
            if top not in basis:
                break
            value ^= basis[top][0]
            combo ^= basis[top][1]
        if value == 0:
            return galois.Poly([(combo >> k) & 1 for k in range(degree, -1, -1)], field=GF2)
        basis[value.bit_length() - 1] = (value, combo)
    raise ValueError("no minimal polynomial")


def generators():
    m1, m3, m5 = [minimal_poly(i) for i in (1, 3, 5)]
    assert m1 == galois.Poly.Str("x^10 + x^3 + 1", field=GF2)
    g_hor = m1 * m3 * m5 * galois.Poly([1, 1, 1], field=GF2)
    g_slp = (reciprocal(m1) * reciprocal(m3) * reciprocal(m5)
             * galois.Poly([1, 0, 1], field=GF2))
    assert g_hor.degree == 32 and g_slp.degree == 32
    return g_hor, g_slp


def poly_int(poly):
    value = 0
    for degree in poly.nonzero_degrees:
        value |= 1 << int(degree)
    return value


def xpow_mod(power, modulus):
    return poly_int(galois.Poly.Degrees([power], field=GF2) % modulus)


def syndrome_word(position, factor):
    s1 = int(ALPHA**position)
    s3 = int(ALPHA**(3 * position))
    s5 = int(ALPHA**(5 * position))
    residue = xpow_mod(position, factor)
    return s1 | (s3 << 10) | (s5 << 20) | (residue << 30)


def slope_rows():
    """slope[I, J] = R, the slope row that holds bit (I, J)."""
    rows = np.arange(ROWS)[:, None]
    cols = np.arange(COLS)[None, :]
    return 32 * (((rows // 32) - (cols // 64)) % 16) + ((rows - cols - 1) % 32)


def slope_array(array):
    slope = np.zeros_like(array)
    rmap = slope_rows()
    cols = np.broadcast_to(np.arange(COLS)[None, :], array.shape)
    slope[rmap, cols] = array
    return slope


def xor_reduce(bits, weights):
    """Row-wise XOR of weights[J] over the set bits of each row."""
    out = np.zeros(bits.shape[0], dtype=np.uint64)
    wide = bits.astype(np.int64)
    for plane in range(32):
        column = ((weights >> plane) & 1).astype(np.int64)
        out |= ((wide @ column) & 1).astype(np.uint64) << np.uint64(plane)
    return out


@functools.lru_cache(maxsize=None)
def column_weights(mode):
    if mode == 0:
        hor_w = np.array([syndrome_word(j, galois.Poly([1, 1, 1], field=GF2))
                          if j < CODE_LEN else 0 for j in range(COLS)], dtype=np.uint64)
        slp_w = np.array([syndrome_word(CODE_LEN - 1 - j, galois.Poly([1, 0, 1], field=GF2))
                          if j < CODE_LEN else 0 for j in range(COLS)], dtype=np.uint64)
    else:
        g_hor, g_slp = generators()
        hor_w = np.array([xpow_mod(j, g_hor) if 64 <= j < CODE_LEN else 0
                          for j in range(COLS)], dtype=np.uint64)
        slp_w = np.array([xpow_mod(j, g_slp) if 64 <= j < CODE_LEN else 0
                          for j in range(COLS)], dtype=np.uint64)
    return hor_w, slp_w


def expected_words(array, mode):
    hor_w, slp_w = column_weights(mode)
    return np.concatenate([xor_reduce(array, hor_w), xor_reduce(slope_array(array), slp_w)])


# -----------------------------------------------------------------------------
# Transmission order
# -----------------------------------------------------------------------------


def half_word_place(half):
    otu_row, pos = divmod(half, OTU_ROW_HALVES)
    if pos < INFO_HALVES:
        info = INFO_HALVES * otu_row + pos
        return CODE_LEN - 1 - info // 4, 128 * (info % 4)
    fec = pos - INFO_HALVES
    return 63 - 4 * otu_row - fec // 4, 128 * (fec % 4)


def superframe_words(array):
    words = []
    for word in range(SF_WORDS):
        value = 0
        for half in (2 * word, 2 * word + 1):
            col, base = half_word_place(half)
            packed = np.packbits(array[base:base + 128, col]).tobytes()
            value = (value << 128) | int.from_bytes(packed, "big")
        words.append(value)
    return words


def self_check():
    """Multiples of the generators must give zero syndrome words."""
    g_hor, g_slp = generators()
    hor_w, slp_w = column_weights(0)
    rng = np.random.default_rng(1)
    for gen, weights in ((g_hor, hor_w), (g_slp, slp_w)):
        msg = galois.Poly(rng.integers(0, 2, CODE_LEN - 32), field=GF2)
        bits = np.zeros((1, COLS), dtype=np.uint8)
        for degree in (msg * gen).nonzero_degrees:
            bits[0, int(degree)] = 1
        assert xor_reduce(bits, weights)[0] == 0, "reference syndrome map is wrong"


def write_test(name, out_dir):
    test = TESTS[name]
    mode = 1 if name.startswith("rem") else 0
    rng = np.random.default_rng(test["seed"])
    os.makedirs(out_dir, exist_ok=True)

    words = []
    flags = []
    expect = []
    pending_end = None
    reset_next = False
    cut_sf, cut_word = test.get("cut", (None, None))
    for index, ok in enumerate(test["ok"]):
        array = rng.integers(0, 2, size=(ROWS, COLS), dtype=np.uint8)
        array[:, CODE_LEN:] = 0
        if test["ones"] == index:
            array[:, 124:128] = 1
        for word in range(test["gap_words"]):
            words.append(int(rng.integers(0, 1 << 62)) << 192)
            flags.append((pending_end or 0) | (8 if reset_next else 0))
            pending_end = None
            reset_next = False
        for word, value in enumerate(superframe_words(array)):
            if index == cut_sf and word == cut_word:
                break
            flag = (1 if word == 0 else 0) | (8 if reset_next else 0)
            reset_next = False
            if pending_end is not None:
                flag |= pending_end
                pending_end = None
            words.append(value)
            flags.append(flag)
        if index == cut_sf:
            reset_next = True
            continue
        pending_end = 2 | (4 if ok else 0)
        if ok:
            expect.append(expected_words(array, mode))
    words.append(0)
    flags.append(pending_end)

    with open(os.path.join(out_dir, "words.hex"), "w") as out:
        out.writelines(f"{value:064x}\n" for value in words)
    with open(os.path.join(out_dir, "flags.hex"), "w") as out:
        out.writelines(f"{value:x}\n" for value in flags)
    with open(os.path.join(out_dir, "expect.hex"), "w") as out:
        for block in expect:
            out.writelines(f"{int(value):08x}\n" for value in block)
    with open(os.path.join(out_dir, "meta.hex"), "w") as out:
        out.write(f"{len(words):x}\n{len(test['ok']):x}\n")
        out.writelines(f"{ok | (2 if index == cut_sf else 0):x}\n"
                       for index, ok in enumerate(test["ok"]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder that gets one subfolder per test")
    parser.add_argument("tests", nargs="*", default=sorted(TESTS))
    args = parser.parse_args()
    self_check()
    for name in args.tests:
        write_test(name, os.path.join(args.out, name))


if __name__ == "__main__":
    main()
