#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : reference vectors for the sx_bdc smoke test
# =============================================================================
"""Expected results follow the decoding rule of the code definition, with the
locator roots found by trying every nonzero element rather than in closed form.
Each line holds category, code, syndrome word, fail, count, positions, own and
cross words, in hex.
"""

import argparse
import sys

import galois
import numpy as np

SMOKE_SEED = 0x5BDC0001

CODE_HOR = 0
CODE_SLP = 1
CODE_LEN = 1020
FIELD_ORDER = 1023
SHORT_FIRST = 1020

CATEGORIES = [
    "clean",
    "single",
    "double",
    "triple",
    "triple_pure_cubic",
    "four",
    "five",
    "residue_mismatch",
    "random_word",
    "degenerate",
]

GF = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
ALPHA = GF(2)
NONZERO = GF(np.arange(1, FIELD_ORDER + 1))
NONZERO_LOG = np.asarray(NONZERO.log(), dtype=np.int64)
LOG_NONZERO = dict(zip(NONZERO.tolist(), NONZERO_LOG.tolist()))
EXTRA = {
    CODE_HOR: galois.Poly.Str("x^2 + x + 1"),
    CODE_SLP: galois.Poly.Str("x^2 + 1"),
}


# -----------------------------------------------------------------------------
# Syndrome words
# -----------------------------------------------------------------------------

def position_of(code, column):
    return column if code == CODE_HOR else CODE_LEN - 1 - column


def column_of(code, position):
    return position if code == CODE_HOR else CODE_LEN - 1 - position


def _single_bit_tables():
    positions = np.arange(FIELD_ORDER)
    x = ALPHA**positions
    powers = np.stack([x, x**3, x**5]).astype(np.int64)
    residues = {
        code: [int(galois.Poly.Degrees([int(p)]) % extra) for p in positions]
        for code, extra in EXTRA.items()
    }
    return powers, residues


POWERS, RESIDUES = _single_bit_tables()


def residue_of(code, positions):
    value = 0
    for position in positions:
        value ^= RESIDUES[code][position]
    return value


def syndrome_of_positions(code, positions):
    s1 = 0
    s3 = 0
    s5 = 0
    for position in positions:
        s1 ^= int(POWERS[0, position])
        s3 ^= int(POWERS[1, position])
        s5 ^= int(POWERS[2, position])
    residue = residue_of(code, positions)
    return s1 | (s3 << 10) | (s5 << 20) | (residue << 30)


def syndrome_of_columns(code, columns):
    return syndrome_of_positions(code, [position_of(code, c) for c in columns])


# -----------------------------------------------------------------------------
# Reference decoder
# -----------------------------------------------------------------------------

def decode_batch(codes, words):
    """Return (fail, columns) for every syndrome word."""
    words = np.asarray(words, dtype=np.int64)
    s1 = GF(words & 0x3FF)
    s3 = GF((words >> 10) & 0x3FF)
    s5 = GF((words >> 20) & 0x3FF)
    residues = (words >> 30) & 0x3

    clean = (s1 == 0) & (s3 == 0) & (s5 == 0)
    d = s1**3 + s3
    d_zero = d == 0
    single = ~clean & d_zero & (s1 != 0) & (s5 == s1**5)
    sigma2 = (s5 + s1**2 * s3) / GF(np.where(d_zero, 1, d.view(np.ndarray)))
    sigma3 = d + s1 * sigma2
    triple = ~clean & ~d_zero & (sigma3 != 0)
    double = ~clean & ~d_zero & (sigma3 == 0)
    degree = np.select([single, double, triple], [1, 2, 3], 0)
    rejected = ~clean & d_zero & ~single

    # x^(3 - degree) * locator has the same nonzero roots as the locator
    a1 = GF(np.where(clean | rejected, 0, s1.view(np.ndarray)))
    a2 = GF(np.where(double | triple, sigma2.view(np.ndarray), 0))
    a3 = GF(np.where(triple, sigma3.view(np.ndarray), 0))

    results = []
    for start in range(0, len(words), 256):
        rows = slice(start, start + 256)
        x = NONZERO[np.newaxis, :]
        values = ((x + a1[rows, np.newaxis]) * x + a2[rows, np.newaxis]) * x + a3[rows, np.newaxis]
        root_mask = np.asarray(values == 0)
        for offset, mask in enumerate(root_mask):
            i = start + offset
            positions = [int(p) for p in NONZERO_LOG[mask]]
            code = int(codes[i])
            if rejected[i] or len(positions) != degree[i]:
                results.append((True, []))
            elif any(p >= SHORT_FIRST for p in positions):
                results.append((True, []))
            elif residue_of(code, positions) != residues[i]:
                results.append((True, []))
            else:
                results.append((False, sorted(column_of(code, p) for p in positions)))
    return results


def expected_line(category, code, word, fail, columns):
    pos = 0
    own = 0
    cross = 0
    for k, column in enumerate(columns):
        pos |= column << (10 * k)
        own |= syndrome_of_columns(code, [column]) << (32 * k)
        cross |= syndrome_of_columns(1 - code, [column]) << (32 * k)
    return (f"{category:x} {code:x} {word:08x} {int(fail):x} {len(columns):x} "
            f"{pos:08x} {own:024x} {cross:024x}")


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

def random_columns(rng, count):
    return sorted(int(c) for c in rng.choice(CODE_LEN, size=count, replace=False))


def pure_cubic_columns(rng, code):
    """Three errors whose shifted locator has no linear term."""
    omega = ALPHA**341
    while True:
        s1 = GF(int(rng.integers(1, FIELD_ORDER + 1)))
        y = GF(int(rng.integers(1, FIELD_ORDER + 1)))
        roots = [s1 + y, s1 + y * omega, s1 + y * omega**2]
        if any(x == 0 for x in roots):
            continue
        positions = [LOG_NONZERO[int(x)] for x in roots]
        if max(positions) >= SHORT_FIRST:
            continue
        return sorted(column_of(code, p) for p in positions)


def degenerate_words(rng):
    """Words that reach the D = 0 and E = 0 branches without real errors."""
    words = []
    for _ in range(40):
        s3 = GF(int(rng.integers(0, 1024)))
        s5 = GF(int(rng.integers(1, 1024)))
        words.append(int(s3) << 10 | int(s5) << 20)
    for _ in range(40):
        s1 = GF(int(rng.integers(1, 1024)))
        s5 = GF(int(rng.integers(0, 1024)))
        words.append(int(s1) | int(s1**3) << 10 | int(s5) << 20)
    for _ in range(40):
        s1 = GF(int(rng.integers(0, 1024)))
        s3 = GF(int(rng.integers(0, 1024)))
        words.append(int(s1) | int(s3) << 10 | int(s1**5) << 20)
    return [w | int(rng.integers(0, 4)) << 30 for w in words]


def build(rng, scale):
    cases = []
    for code in (CODE_HOR, CODE_SLP):
        cases.append(("clean", code, 0, []))
        for column in range(CODE_LEN):
            cases.append(("single", code, syndrome_of_columns(code, [column]), [column]))
        for weight, name, count in ((2, "double", 600), (3, "triple", 600),
                                    (4, "four", 300), (5, "five", 300)):
            for _ in range(count * scale):
                columns = random_columns(rng, weight)
                known = columns if weight <= 3 else None
                cases.append((name, code, syndrome_of_columns(code, columns), known))
        for _ in range(100 * scale):
            columns = pure_cubic_columns(rng, code)
            cases.append(("triple_pure_cubic", code, syndrome_of_columns(code, columns), columns))
        for _ in range(150 * scale):
            columns = random_columns(rng, int(rng.integers(0, 4)))
            word = syndrome_of_columns(code, columns) ^ (int(rng.integers(1, 4)) << 30)
            cases.append(("residue_mismatch", code, word, None))
        for _ in range(300 * scale):
            word = int(rng.integers(0, 1 << 32))
            cases.append(("random_word", code, word, None))
        for word in degenerate_words(rng):
            cases.append(("degenerate", code, word, None))
    order = rng.permutation(len(cases))
    return [cases[i] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--scale", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(SMOKE_SEED)
    cases = build(rng, args.scale)

    results = decode_batch([c[1] for c in cases], [c[2] for c in cases])

    tally = {name: [0, 0] for name in CATEGORIES}
    lines = []
    for (name, code, word, known), (fail, columns) in zip(cases, results):
        lines.append(expected_line(CATEGORIES.index(name), code, word, fail, columns))
        tally[name][int(fail)] += 1
        if known is not None and (fail or columns != known):
            print(f"reference decoder missed {name} code {code} columns {known}", file=sys.stderr)
            return 1
        if name == "residue_mismatch" and not fail:
            print(f"reference decoder accepted a residue mismatch {word:08x}", file=sys.stderr)
            return 1

    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")

    print(f"{len(lines)} vectors")
    for name in CATEGORIES:
        corrected, failed = tally[name]
        print(f"  {name:<18} {corrected:6d} decoded {failed:6d} failing")
    return 0


if __name__ == "__main__":
    sys.exit(main())
