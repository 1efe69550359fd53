#!/usr/bin/env python3
# =============================================================================
# check_code.py : model code primitives against the galois package
# =============================================================================
import argparse
import subprocess
import sys

import galois
import numpy as np

SEED_DOUBLE = 0x5358_0002
SEED_TRIPLE = 0x5358_0003
SEED_QUAD = 0x5358_0004
SEED_RANDOM = 0x5358_0005
SEED_ENCODE = 0x5358_0006
SEED_SHORT = 0x5358_0007
CASES = 2000
CODE_LEN = 1020
ORDER = 1023
ROWS = 512
SF_WORDS = 2040

GF = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
GF2 = galois.GF2
ALPHA = GF(2)
EXTRA = {0: galois.Poly.Int(0b111), 1: galois.Poly.Int(0b101)}
POWER_TABLE = np.array(ALPHA ** np.arange(ORDER), dtype=np.int64)
POWERS = [int(p) for p in POWER_TABLE]
LOG = {p: j for j, p in enumerate(POWERS)}
EXPONENTS = np.arange(ORDER)
RESIDUE = {code: [int(galois.Poly.Degrees([j], field=GF2) % EXTRA[code]) for j in range(ORDER)]
           for code in (0, 1)}


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {message}")


# -----------------------------------------------------------------------------
# Model access
# -----------------------------------------------------------------------------
def run_batch(cli, lines):
    text = "".join(line + "\n" for line in lines)
    result = subprocess.run([cli, "batch"], input=text, capture_output=True, text=True, check=True)
    out = result.stdout.split("\n")
    if len(out) - 1 != len(lines):
        raise RuntimeError(f"model answered {len(out) - 1} of {len(lines)} lines")
    return out[:-1]


def model_decode(cli, requests):
    answers = run_batch(cli, [f"d {code} {syn:x}" for code, syn in requests])
    results = []
    for answer in answers:
        count, fail, *columns = (int(field) for field in answer.split())
        results.append((count, fail, columns[:count]))
    return results


# -----------------------------------------------------------------------------
# Reference syndromes and decoding rule
# -----------------------------------------------------------------------------
def position(code, column):
    return 1019 - column if code else column


def residue_of(code, positions):
    value = 0
    for j in positions:
        value ^= RESIDUE[code][j]
    return value


# Field addition is XOR, so the power table from galois is summed as integers
def syndrome_word(code, positions):
    s1 = s3 = s5 = 0
    for j in positions:
        s1 ^= POWERS[j]
        s3 ^= POWERS[(3 * j) % ORDER]
        s5 ^= POWERS[(5 * j) % ORDER]
    return s1 | (s3 << 10) | (s5 << 20) | (residue_of(code, positions) << 30)


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return POWERS[(LOG[a] + LOG[b]) % ORDER]


def gf_div(a, b):
    if a == 0:
        return 0
    return POWERS[(LOG[a] - LOG[b]) % ORDER]


def gf_pow(a, e):
    if a == 0:
        return 0
    return POWERS[(LOG[a] * e) % ORDER]


# Locator values at every nonzero x = alpha^i, as exponent arithmetic on the table
def locator_roots(coefficients):
    degree = len(coefficients) - 1
    value = np.zeros(ORDER, dtype=np.int64)
    for k, c in enumerate(coefficients):
        if c:
            value ^= POWER_TABLE[(LOG[c] + (degree - k) * EXPONENTS) % ORDER]
    return [int(j) for j in np.nonzero(value == 0)[0]]


def rule_decode(code, syn):
    s1 = syn & 0x3FF
    s3 = (syn >> 10) & 0x3FF
    s5 = (syn >> 20) & 0x3FF
    residue = (syn >> 30) & 3
    d = gf_pow(s1, 3) ^ s3

    if s1 == 0 and s3 == 0 and s5 == 0:
        positions = []
    elif d == 0:
        if s1 != 0 and s5 == gf_pow(s1, 5):
            positions = [LOG[s1]]
        else:
            return 0, 1, []
    else:
        sigma2 = gf_div(s5 ^ gf_mul(gf_pow(s1, 2), s3), d)
        sigma3 = d ^ gf_mul(s1, sigma2)
        if sigma3:
            positions = locator_roots([1, s1, sigma2, sigma3])
            degree = 3
        else:
            positions = locator_roots([1, s1, sigma2])
            degree = 2
        if len(positions) != degree:
            return 0, 1, []

    if any(j >= CODE_LEN for j in positions):
        return 0, 1, []
    if residue_of(code, positions) != residue:
        return 0, 1, []
    columns = sorted(position(code, j) for j in positions)
    return len(columns), 0, columns


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_generators(cli, tally):
    text = subprocess.run([cli, "gen"], capture_output=True, text=True, check=True).stdout.split()
    model = {text[0]: int(text[1], 16), text[2]: int(text[3], 16)}
    m1, m3, m5 = ((ALPHA**e).minimal_poly() for e in (1, 3, 5))
    g_hor = m1 * m3 * m5 * EXTRA[0]
    g_slp = m1.reverse() * m3.reverse() * m5.reverse() * EXTRA[1]
    tally.check(model.get("gH") == int(g_hor), f"gH model {model.get('gH', 0):x} galois {int(g_hor):x}")
    tally.check(model.get("gS") == int(g_slp), f"gS model {model.get('gS', 0):x} galois {int(g_slp):x}")
    return g_hor, g_slp


def check_contributions(cli, tally):
    lines = [f"c {code} {column:x}" for code in (0, 1) for column in range(CODE_LEN)]
    answers = run_batch(cli, lines)
    bad = 0
    for index, answer in enumerate(answers):
        code, column = divmod(index, CODE_LEN)
        expect = syndrome_word(code, [position(code, column)])
        if int(answer, 16) != expect:
            bad += 1
            if bad <= 5:
                print(f"FAIL contribution code {code} column {column}: {answer} != {expect:08x}")
    tally.check(bad == 0, f"{bad} single-bit contributions differ")


def bch_positions(bch, positions_list):
    received = np.zeros((len(positions_list), ORDER), dtype=int)
    for k, positions in enumerate(positions_list):
        for j in positions:
            received[k, ORDER - 1 - j] = 1
    corrected = bch.decode(GF2(received), output="codeword")
    found = []
    for k in range(len(positions_list)):
        flips = np.nonzero(np.asarray(corrected[k]) != received[k])[0]
        found.append(sorted(ORDER - 1 - int(index) for index in flips))
    return found


def check_patterns(cli, tally, bch, name, code, patterns, sample):
    requests = [(code, syndrome_word(code, p)) for p in patterns]
    answers = model_decode(cli, requests)
    reference = bch_positions(bch, patterns[:sample]) if sample else []
    reference += [sorted(p) for p in patterns[sample:]]
    bad = 0
    for p, answer, ref in zip(patterns, answers, reference):
        expect = sorted(position(code, j) for j in p)
        ok = answer == (len(p), 0, expect) and ref == sorted(p)
        if not ok:
            bad += 1
            if bad <= 5:
                print(f"FAIL {name} code {code} positions {sorted(p)}: model {answer}, galois {ref}")
    tally.check(bad == 0, f"{name} code {code}: {bad} of {len(patterns)} patterns differ")


def check_rule(cli, tally, name, code, syndromes):
    answers = model_decode(cli, [(code, s) for s in syndromes])
    bad = 0
    inconsistent = 0
    fails = 0
    for syn, answer in zip(syndromes, answers):
        expect = rule_decode(code, syn)
        if answer != expect:
            bad += 1
            if bad <= 5:
                print(f"FAIL {name} code {code} syn {syn:08x}: model {answer}, rule {expect}")
        count, fail, columns = answer
        fails += fail
        if not fail:
            found = [position(code, c) for c in columns]
            if syndrome_word(code, found) != syn:
                inconsistent += 1
    tally.check(bad == 0, f"{name} code {code}: {bad} of {len(syndromes)} words differ from the rule")
    tally.check(inconsistent == 0, f"{name} code {code}: {inconsistent} corrections do not close the word")
    print(f"{name} code {code}: {len(syndromes)} words, {fails} fail, {len(syndromes) - fails} corrected")


# -----------------------------------------------------------------------------
# Encoded superframes
# -----------------------------------------------------------------------------
def superframe_array(words):
    bits = np.zeros((ROWS, 1024), dtype=np.uint8)
    for h in range(2 * SF_WORDS):
        word = words[h // 2]
        top = 127 if h & 1 else 255
        otu_row, place = divmod(h, 255)
        if place < 239:
            n = 239 * otu_row + place
            column, row0 = 1019 - n // 4, 128 * (n % 4)
        else:
            f = place - 239
            column, row0 = 63 - 4 * otu_row - f // 4, 128 * (f % 4)
        for k in range(128):
            bits[row0 + k, column] = (word >> (top - k)) & 1
    return bits


def slope_array(bits):
    rows, columns = np.meshgrid(np.arange(ROWS), np.arange(1024), indexing="ij")
    slope_rows = 32 * (((rows // 32) - (columns // 64)) % 16) + ((rows - columns - 1) % 32)
    slope = np.zeros_like(bits)
    slope[slope_rows, columns] = bits
    return slope


def remainder_table(g):
    table = np.zeros((CODE_LEN, 32), dtype=np.int64)
    for j in range(CODE_LEN):
        remainder = int(galois.Poly.Degrees([j], field=GF2) % g)
        table[j] = [(remainder >> k) & 1 for k in range(32)]
    return table


# Row remainders as a GF(2) product with the table of x^J mod g
def remainders(array, table):
    return (array[:, :CODE_LEN].astype(np.int64) @ table) % 2


def check_encoder(cli, tally, g_hor, g_slp, superframes):
    text = subprocess.run([cli, "encode", str(SEED_ENCODE), str(superframes)],
                          capture_output=True, text=True, check=True).stdout.split()
    tally.check(len(text) == superframes * SF_WORDS, f"encoder gave {len(text)} words")
    table_hor = remainder_table(g_hor)
    table_slp = remainder_table(g_slp)
    for n in range(len(text) // SF_WORDS):
        words = [int(w, 16) for w in text[n * SF_WORDS:(n + 1) * SF_WORDS]]
        bits = superframe_array(words)
        slope = slope_array(bits)
        open_rows = [int(remainders(bits, table_hor).any(axis=1).sum()),
                     int(remainders(slope, table_slp).any(axis=1).sum())]
        fill = int(bits[:, CODE_LEN:].sum())
        tally.check(open_rows == [0, 0] and fill == 0,
                    f"superframe {n}: {open_rows[0]} horizontal and {open_rows[1]} slope rows open, "
                    f"{fill} fill bits")
        print(f"superframe {n}: {int(bits.sum())} ones, horizontal and slope rows checked")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cli", default="build/model/sx_model_cli")
    parser.add_argument("--cases", type=int, default=CASES)
    parser.add_argument("--superframes", type=int, default=2)
    parser.add_argument("--bch-sample", type=int, default=10,
                        help="patterns per set also decoded by galois BCH, which is slow to compile")
    args = parser.parse_args()

    tally = Tally()
    try:
        bch = galois.BCH(ORDER, ORDER - 30)
        g_hor, g_slp = check_generators(args.cli, tally)
        check_contributions(args.cli, tally)

        for code in (0, 1):
            check_patterns(args.cli, tally, bch, "single", code, [[j] for j in range(CODE_LEN)],
                           args.bch_sample)
            for name, seed, weight in (("double", SEED_DOUBLE, 2), ("triple", SEED_TRIPLE, 3)):
                rng = np.random.default_rng(seed + code)
                patterns = [list(rng.choice(CODE_LEN, weight, replace=False)) for _ in range(args.cases)]
                check_patterns(args.cli, tally, bch, name, code, patterns, args.bch_sample)

            rng = np.random.default_rng(SEED_QUAD + code)
            quads = [[int(j) for j in rng.choice(CODE_LEN, 4, replace=False)] for _ in range(args.cases)]
            check_rule(args.cli, tally, "quad", code, [syndrome_word(code, q) for q in quads])

            # Locators with a root in the shortened positions 1020 to 1022
            rng = np.random.default_rng(SEED_SHORT + code)
            short = [[j] for j in range(CODE_LEN, ORDER)]
            for n in range(args.cases // 4):
                short.append([int(rng.integers(CODE_LEN, ORDER))]
                             + [int(j) for j in rng.choice(CODE_LEN, 1 + n % 2, replace=False)])
            check_rule(args.cli, tally, "shortened", code, [syndrome_word(code, p) for p in short])

            rng = np.random.default_rng(SEED_RANDOM + code)
            words = [int(w) for w in rng.integers(0, 1 << 32, args.cases, dtype=np.uint64)]
            words += [0, 1 << 30, 2 << 30, 3 << 30]
            check_rule(args.cli, tally, "random", code, words)

        check_encoder(args.cli, tally, g_hor, g_slp, args.superframes)
    except (OSError, subprocess.CalledProcessError, RuntimeError, ValueError) as error:
        print(f"FAIL {error}")
        tally.failed += 1

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
