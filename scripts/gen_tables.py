#!/usr/bin/env python3
# =============================================================================
# gen_tables.py : constant tables for the RTL
# =============================================================================
"""Writes rtl/tables/sx_gf_tables.vh, sx_syn_tables.vh and sx_enc_tables.vh.

The script also proves the extra-parity matrix A invertible and checks that
its inverse is block-circulant. It exits non-zero when either check fails.
With --check it only compares the committed tables with fresh ones.
"""

import argparse
import os
import sys

import galois
import numpy as np

GF2 = galois.GF(2)
GF = galois.GF(2**10, irreducible_poly="x^10+x^3+1")
ALPHA = GF.primitive_element
ORDER = 1023
NBITS = 32

# -----------------------------------------------------------------------------
# Field and generators
# -----------------------------------------------------------------------------


def minimal_polys():
    return [(ALPHA**i).minimal_poly() for i in (1, 3, 5)]


def reciprocal(poly):
    return galois.Poly(poly.coeffs[::-1], field=GF2)


def generators():
    m1, m3, m5 = minimal_polys()
    g_hor = m1 * m3 * m5 * galois.Poly([1, 1, 1], field=GF2)
    g_slp = (reciprocal(m1) * reciprocal(m3) * reciprocal(m5)
             * galois.Poly([1, 0, 1], field=GF2))
    return g_hor, g_slp


def poly_bits(poly, width):
    bits = np.zeros(width, dtype=np.uint8)
    for degree in poly.nonzero_degrees:
        bits[degree] = 1
    return bits


def xpow_mod(power, modulus):
    return galois.Poly.Degrees([power], field=GF2) % modulus


def elem_bits(value):
    value = int(value)
    return np.array([(value >> i) & 1 for i in range(10)], dtype=np.uint8)


def gf_exp(i):
    return int(ALPHA ** (i % ORDER))


def gf_log(x):
    return 0 if x == 0 else int(np.log(GF(x)))


# -----------------------------------------------------------------------------
# Linear maps as 32 by 32 GF(2) matrices (row k = output bit k)
# -----------------------------------------------------------------------------


def mul_const_matrix(const):
    mat = np.zeros((10, 10), dtype=np.uint8)
    for col in range(10):
        mat[:, col] = elem_bits(GF(1 << col) * const)
    return mat


def syndrome_matrix(step_consts, res_step):
    mat = np.zeros((NBITS, NBITS), dtype=np.uint8)
    for idx, const in enumerate(step_consts):
        lo = 10 * idx
        mat[lo:lo + 10, lo:lo + 10] = mul_const_matrix(const)
    mat[30:32, 30:32] = res_step
    return mat


def residue_of_power(power, factor):
    return poly_bits(xpow_mod(power, factor), 2)


def residue_step(factor):
    mat = np.zeros((2, 2), dtype=np.uint8)
    for col in range(2):
        mat[:, col] = poly_bits(
            (galois.Poly.Degrees([col], field=GF2)
             * galois.Poly.Degrees([32], field=GF2)) % factor, 2)
    return mat


def seg_matrix(point_of, factor):
    mat = np.zeros((NBITS, NBITS), dtype=np.uint8)
    for j in range(32):
        for idx, power in enumerate((1, 3, 5)):
            mat[10 * idx:10 * idx + 10, j] = elem_bits(point_of(power) ** j)
        mat[30:32, j] = residue_of_power(j, factor)
    return mat


def syn_tables():
    f_hor = galois.Poly([1, 1, 1], field=GF2)
    f_slp = galois.Poly([1, 0, 1], field=GF2)
    tables = {}

    tables["SX_SYN_H_STEP"] = syndrome_matrix(
        [ALPHA ** (32 * p) for p in (1, 3, 5)], residue_step(f_hor))
    tables["SX_SYN_H_SEG"] = seg_matrix(lambda p: ALPHA**p, f_hor)

    # Slope rows are evaluated at alpha^-i in column order, then scaled by
    # alpha^(1019 i) to give the syndromes of the reversed row.
    inv = [ALPHA ** ((-p) % ORDER) for p in (1, 3, 5)]
    step_s = syndrome_matrix([c**32 for c in inv], residue_step(f_slp))
    seg_s = seg_matrix(lambda p: ALPHA ** ((-p) % ORDER), f_slp)
    fin = syndrome_matrix([ALPHA ** ((1019 * p) % ORDER) for p in (1, 3, 5)],
                          np.array([[0, 1], [1, 0]], dtype=np.uint8))
    tables["SX_SYN_S_STEP"] = step_s
    tables["SX_SYN_S_SEG"] = seg_s
    tables["SX_SYN_S_LAST_STEP"] = (fin.astype(int) @ step_s) % 2
    tables["SX_SYN_S_LAST_SEG"] = (fin.astype(int) @ seg_s) % 2

    g_hor, g_slp = generators()
    for name, gen in (("SX_REM_H_STEP", g_hor), ("SX_REM_S_STEP", g_slp)):
        mat = np.zeros((NBITS, NBITS), dtype=np.uint8)
        for col in range(NBITS):
            mat[:, col] = poly_bits(xpow_mod(32 + col, gen), NBITS)
        tables[name] = mat
    return tables


# -----------------------------------------------------------------------------
# Extra-parity system
# -----------------------------------------------------------------------------


def build_a(g_hor, g_slp):
    mh = np.zeros((NBITS, NBITS), dtype=np.uint8)
    for col in range(NBITS):
        mh[:, col] = poly_bits(xpow_mod(32 + col, g_hor), NBITS)
    xs = np.zeros((NBITS, 64), dtype=np.uint8)
    for col in range(64):
        xs[:, col] = poly_bits(xpow_mod(col, g_slp), NBITS)

    mat = np.zeros((1024, 1024), dtype=np.uint8)
    for r in range(32):
        rows = slice(32 * r, 32 * r + 32)
        for col in range(64):
            i = (r + col + 1) % 32
            if col >= 32:
                mat[rows, 32 * i + col - 32] ^= xs[:, col]
            else:
                for k in range(32):
                    if mh[col, k]:
                        mat[rows, 32 * i + k] ^= xs[:, col]
    return mat, mh


def circulant_blocks(b_mat):
    blocks = []
    for d in range(32):
        blocks.append(b_mat[0:32, 32 * d:32 * d + 32])
    for u in range(32):
        for v in range(32):
            ref = blocks[(v - u) % 32]
            if not np.array_equal(b_mat[32 * u:32 * u + 32, 32 * v:32 * v + 32], ref):
                return None
    return blocks


# -----------------------------------------------------------------------------
# Root tables
# -----------------------------------------------------------------------------


def root_tables():
    elems = GF(np.arange(1024))
    squares_plus = elems**2 + elems
    cubes = elems**3
    dcub = elems**3 + elems
    qsolve = [0] * 1024
    cbrt = [0] * 1024
    droots = [[] for _ in range(1024)]
    for z in range(1024):
        c = int(squares_plus[z])
        if not qsolve[c] & 0x400:
            qsolve[c] = 0x400 | z
        c = int(cubes[z])
        if not cbrt[c] & 0x400:
            cbrt[c] = 0x400 | z
        droots[int(dcub[z])].append(z)
    dcub_word = []
    for d in range(1024):
        roots = sorted(droots[d])
        word = len(roots) << 30
        for k, root in enumerate(roots):
            word |= root << (10 * k)
        dcub_word.append(word)
    return qsolve, cbrt, dcub_word


# -----------------------------------------------------------------------------
# Writers
# -----------------------------------------------------------------------------


def banner(name, text):
    rule = "// " + "=" * 77
    return (f"{rule}\n// {name} : {text}\n{rule}\n"
            "// Generated by scripts/gen_tables.py. Do not edit.\n\n")


def matrix_literal(mat):
    rows, cols = mat.shape
    value = 0
    for k in range(rows):
        for c in range(cols):
            if mat[k, c]:
                value |= 1 << (cols * k + c)
    digits = (rows * cols + 3) // 4
    return f"{rows * cols}'h{value:0{digits}x}"


def function_table(name, in_w, out_w, values):
    lines = [f"function automatic [{out_w - 1}:0] {name};",
             f"  input [{in_w - 1}:0] value;",
             "  begin",
             "    case (value)"]
    digits = (out_w + 3) // 4
    for idx, val in enumerate(values):
        lines.append(f"      {in_w}'d{idx:<4d}: {name} = {out_w}'h{val:0{digits}x};")
    lines += [f"      default: {name} = {out_w}'h{0:0{digits}x};",
              "    endcase",
              "  end",
              "endfunction", ""]
    return "\n".join(lines)


def write_gf(path):
    qsolve, cbrt, dcub = root_tables()
    exp_table = [gf_exp(i) for i in range(1024)]
    log_table = [gf_log(x) for x in range(1024)]
    text = banner("sx_gf_tables.vh", "GF(2^10) log, antilog and root tables")
    text += "// sx_gf_qsolve: {ok, z} with z^2 + z = c\n"
    text += "// sx_gf_cbrt:   {ok, y} with y^3 = c, the others are y w and y w^2, w = alpha^341\n"
    text += "// sx_gf_dcub:   {count, z2, z1, z0}, the distinct roots of z^3 + z + d, ascending\n\n"
    text += function_table("sx_gf_exp", 10, 10, exp_table)
    text += "\n" + function_table("sx_gf_log", 10, 10, log_table)
    text += "\n" + function_table("sx_gf_qsolve", 10, 11, qsolve)
    text += "\n" + function_table("sx_gf_cbrt", 10, 11, cbrt)
    text += "\n" + function_table("sx_gf_dcub", 10, 32, dcub)
    return path, text


def write_syn(path):
    text = banner("sx_syn_tables.vh", "Horner step and segment matrices")
    for name, mat in syn_tables().items():
        text += f"localparam [1023:0] {name:<19s} = {matrix_literal(mat)};\n"
    return path, text


def write_enc(path, mh, blocks):
    text = banner("sx_enc_tables.vh", "extra-parity solver and final-parity matrices")
    text += "// Block (u, v) of B is SX_B_BLOCKS[1024*((v-u) mod 32) +: 1024]\n\n"
    text += f"localparam [1023:0] SX_MH = {matrix_literal(mh)};\n\n"
    whole = np.zeros((32, 1024), dtype=np.uint8)
    value = 0
    for d, blk in enumerate(blocks):
        for k in range(32):
            for c in range(32):
                if blk[k, c]:
                    value |= 1 << (1024 * d + 32 * k + c)
    del whole
    text += f"localparam [32767:0] SX_B_BLOCKS = 32768'h{value:08192x};\n"
    return path, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "..", "rtl", "tables"))
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    g_hor, g_slp = generators()
    if galois.gcd(g_hor, g_slp) != 1:
        sys.exit("gen_tables: gH and gS share a factor")

    a_mat, mh = build_a(g_hor, g_slp)
    rank = np.linalg.matrix_rank(GF2(a_mat))
    if rank != 1024:
        sys.exit(f"gen_tables: A is singular (rank {rank})")
    b_mat = np.array(np.linalg.inv(GF2(a_mat)), dtype=np.uint8)
    if not np.array_equal((a_mat.astype(int) @ b_mat) % 2, np.eye(1024, dtype=int)):
        sys.exit("gen_tables: inverse check failed")
    blocks = circulant_blocks(b_mat)
    if blocks is None:
        sys.exit("gen_tables: B is not block-circulant")

    files = [write_gf(os.path.join(args.out, "sx_gf_tables.vh")),
             write_syn(os.path.join(args.out, "sx_syn_tables.vh")),
             write_enc(os.path.join(args.out, "sx_enc_tables.vh"), mh, blocks)]

    stale = 0
    for path, text in files:
        if args.check:
            with open(path, encoding="ascii") as handle:
                if handle.read() != text:
                    print(f"gen_tables: {path} differs from the generator")
                    stale += 1
        else:
            with open(path, "w", encoding="ascii") as handle:
                handle.write(text)
    print(f"gen_tables: A rank 1024, B block-circulant, {len(files)} tables "
          + ("checked" if args.check else "written"))
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
