#!/usr/bin/env python3
# =============================================================================
# miscorr_gen.py : four-error rows that decode to shortened roots
# =============================================================================

import random
import sys

import galois

GF = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
ALPHA = GF.primitive_element
CODE_LEN = 1020
ORDER = 1023
SEED = 20261


# -----------------------------------------------------------------------------
# Syndromes and locator
# -----------------------------------------------------------------------------
def syndromes(positions):
    s1 = GF(0)
    s3 = GF(0)
    s5 = GF(0)
    for j in positions:
        s1 += ALPHA ** j
        s3 += ALPHA ** (3 * j)
        s5 += ALPHA ** (5 * j)
    return s1, s3, s5


def locate(s1, s3, s5):
    d = s1 ** 3 + s3
    if s1 == 0 and s3 == 0 and s5 == 0:
        return 0, []
    if d == 0:
        return None, []
    sigma2 = (s5 + s1 ** 2 * s3) / d
    sigma3 = d + s1 * sigma2
    if sigma3 == 0:
        return None, []
    locator = galois.Poly([1, s1, sigma2, sigma3], field=GF)
    roots = locator.roots()
    if len(roots) != 3:
        return None, []
    return 3, sorted(int(r.log()) for r in roots)


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------
def main():
    rng = random.Random(SEED)
    wanted = {1020: 2, 1021: 2, 1022: 2}
    found = []
    while any(wanted.values()):
        errors = rng.sample(range(64, CODE_LEN), 4)
        degree, roots = locate(*syndromes(errors))
        if degree != 3:
            continue
        short = [j for j in roots if j >= CODE_LEN]
        if len(short) != 1 or wanted[short[0]] == 0:
            continue
        if set(roots) & set(errors):
            continue
        wanted[short[0]] -= 1
        found.append((sorted(errors), roots))

    out = sys.stdout
    out.write("# errors (four positions j)    decoded roots (one shortened)\n")
    for errors, roots in found:
        out.write(" ".join("%4d" % j for j in errors))
        out.write("    ")
        out.write(" ".join("%4d" % j for j in roots))
        out.write("\n")


if __name__ == "__main__":
    main()
