#!/usr/bin/env python3
# =============================================================================
# itr_sizing.py : correction queue sizing at BER 1e-3
# =============================================================================

import argparse
import collections
import os
import pickle

import numpy as np

import itr_ref as ref

PIPE = 20
HALF_DRAIN = 64
FLIP_LAT = 4
FLIP_CYCLES = 2
XQ_SLACK = 6
FQ_SLACK = FLIP_LAT + 2


def correction_stream(rng, ber, halves):
    """Per half-iteration, the corrections of each row in schedule order."""
    errors = ref.random_errors(rng, ber)
    hor, slp = ref.syndromes(errors)
    syn = [hor, slp]
    stream = []
    for half in range(halves):
        code = half % 2
        snapshot = list(syn[code])
        rows = []
        for row in range(ref.ROWS):
            if snapshot[row] == 0:
                continue
            cols = ref.decode(code, snapshot[row])
            if not cols:
                continue
            lanes = []
            for j in cols:
                i = row if code == ref.HOR else ref.hor_row(row, j)
                r = ref.slope_row(i, j)
                syn[ref.HOR][i] ^= ref.contrib(ref.HOR, j)
                syn[ref.SLP][r] ^= ref.contrib(ref.SLP, 1019 - j)
                cross = r if code == ref.HOR else i
                lanes.append((cross % 16, ref.flip_queue(ref.data_address(i, j)[0])))
            rows.append((row, lanes))
        stream.append(rows)
    return stream


REASONS = ("bank push limit", "bank FIFO room", "bank deadline", "queue push limit",
           "queue room", "queue deadline")
reasons = collections.Counter()


def read_cycle(row, engines):
    """Cycles alternate between the lower and the upper 256 rows."""
    return 2 * ((row % 256) // engines) + row // 256


def simulate_half(rows, engines, xq_depth, xq_push, fq_depth, fq_push, exact_reserve):
    """Refusals of one half-iteration under the admission rule of sx_itr_adm."""
    half = -(-512 // engines) + HALF_DRAIN
    arrivals = collections.defaultdict(list)
    for row, lanes in rows:
        arrivals[read_cycle(row, engines) + PIPE].extend(lanes)
    xq_count = [0] * 16
    xq_in = [0] * 16
    fq_level = [0] * 32
    fq_occ = [0] * 32
    fq_timer = [0] * 32
    fq_in = [0] * 32
    refused = 0
    peak = [0, 0]
    prev_bank = collections.Counter()
    prev_queue = collections.Counter()
    for t in range(half):
        left = half - t
        # Admission on a cycle-old view of both queues
        bank_rank = collections.Counter()
        queue_rank = collections.Counter()
        adm_bank = [0] * 16
        adm_queue = [0] * 32
        for bank, queue in arrivals.get(t, []):
            kb = bank_rank[bank]
            kq = queue_rank[queue]
            bank_rank[bank] += 1
            queue_rank[queue] += 1
            xq_res = min(xq_push, prev_bank[bank]) if exact_reserve else xq_push
            fq_res = min(fq_push, prev_queue[queue]) if exact_reserve else fq_push
            xq_pos = xq_count[bank] + xq_res + kb
            fq_pos = fq_level[queue] + fq_res + kq
            checks = (kb < xq_push, xq_pos < xq_depth, xq_pos + XQ_SLACK <= left,
                      kq < fq_push, fq_pos < fq_depth, FQ_SLACK + FLIP_CYCLES * fq_pos <= left)
            for name, passed in zip(REASONS, checks):
                if not passed:
                    reasons[name] += 1
            if all(checks):
                adm_bank[bank] += 1
                adm_queue[queue] += 1
            else:
                refused += 1
        prev_bank = bank_rank
        prev_queue = queue_rank
        # Bank FIFOs: pushes a cycle after admission, one pop a cycle
        for b in range(16):
            pop = 1 if xq_count[b] else 0
            xq_count[b] += xq_in[b] - pop
            xq_in[b] = adm_bank[b]
            peak[0] = max(peak[0], xq_count[b])
        # Flip queues: sampled a cycle after admission, one flip per FLIP_CYCLES
        fq_level = list(fq_occ)
        for m in range(32):
            if fq_timer[m]:
                fq_timer[m] -= 1
            elif fq_occ[m]:
                fq_occ[m] -= 1
                fq_timer[m] = FLIP_CYCLES - 1
            fq_occ[m] += fq_in[m]
            fq_in[m] = adm_queue[m]
            peak[1] = max(peak[1], fq_occ[m])
    return refused, peak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--superframes", type=int, default=200)
    parser.add_argument("--ber", type=float, default=1e-3)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--xq", default="16,6")
    parser.add_argument("--fq", default="12,4")
    parser.add_argument("--cache", default="")
    parser.add_argument("--reserve", choices=("limit", "requests"), default="limit")
    args = parser.parse_args()
    xq_depth, xq_push = (int(v) for v in args.xq.split(","))
    fq_depth, fq_push = (int(v) for v in args.fq.split(","))

    if args.cache and os.path.exists(args.cache):
        with open(args.cache, "rb") as f:
            streams = pickle.load(f)
    else:
        rng = np.random.default_rng(args.seed)
        streams = [correction_stream(rng, args.ber, 12) for _ in range(args.superframes)]
        if args.cache:
            with open(args.cache, "wb") as f:
                pickle.dump(streams, f)
    total = sum(len(lanes) for s in streams for rows in s for _, lanes in rows)
    print(f"{args.superframes} superframes at BER {args.ber:g}, {total} corrections")
    print(f"XQ depth {xq_depth} push {xq_push}, FQ depth {fq_depth} push {fq_push}, "
          f"reserve {args.reserve}")
    for engines in range(2, 9):
        refused = 0
        peak = [0, 0]
        lanes_max = 0
        for s in streams:
            for rows in s:
                r, p = simulate_half(rows, engines, xq_depth, xq_push, fq_depth, fq_push,
                                     args.reserve == "requests")
                refused += r
                peak = [max(peak[0], p[0]), max(peak[1], p[1])]
        print(f"DEC_ENGINES {engines}: refused {refused}, peak bank FIFO {peak[0]}, "
              f"peak flip queue {peak[1]}")
        if reasons:
            print("  " + ", ".join(f"{k} {v}" for k, v in sorted(reasons.items())))
            reasons.clear()


if __name__ == "__main__":
    main()
