#!/usr/bin/env python3
# =============================================================================
# run_itr.py : sx_itr unit tests against the reference schedule
# =============================================================================

import argparse
import collections
import concurrent.futures
import os
import subprocess
import sys

import numpy as np

import itr_ref as ref

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HERE = os.path.dirname(os.path.abspath(__file__))

SF_WORDS = 2040
SYN_TAIL = 160
SF_PITCH = 2100
FIRST_START = 100
ITR_DEADLINE = 4800 - 2 - 64
HALF_DRAIN = 64
SCAN_CYCLES = 48
BOTH_GAP = 360

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------


def build(iterations, engines, build_root, jobs):
    out = os.path.join(build_root, f"i{iterations}_e{engines}")
    os.makedirs(out, exist_ok=True)
    bdc = os.path.join(ROOT, "rtl", "sx_bdc.v")
    if not os.path.exists(bdc):
        bdc = os.path.join(HERE, "sx_bdc_model.sv")
    rtl = [os.path.join(ROOT, "rtl", f) for f in
           ("sx_itr.v", "sx_itr_sched.v", "sx_itr_map.v", "sx_itr_adm.v", "sx_itr_xq.v",
            "sx_itr_scan.v")]
    cmd = ["verilator", "--binary", "--timing", "--assert", "-O1", "--x-assign", "unique",
           "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", str(jobs), "-CFLAGS", "-O0", "--output-split", "5000",
           f"-I{ROOT}/rtl/include", f"-I{ROOT}/rtl/tables",
           f"-GITERATIONS={iterations}", f"-GDEC_ENGINES={engines}",
           "--top-module", "tb_sx_itr", "--Mdir", os.path.join(out, "obj"),
           "-o", "sim", *rtl, bdc,
           os.path.join(ROOT, "dv", "checkers", "sx_itr_chk.sv"),
           os.path.join(HERE, "tb_sx_itr.sv")]
    os.makedirs(os.path.join(out, "obj"), exist_ok=True)
    res = subprocess.run(cmd, capture_output=True, text=True)
    if res.returncode != 0:
        sys.stderr.write(res.stdout[-4000:] + res.stderr[-4000:])
        return None
    return os.path.join(out, "obj", "sim")


def build_map(build_root, jobs):
    out = os.path.join(build_root, "map")
    cmd = ["verilator", "--binary", "--timing", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", str(jobs),
           "-CFLAGS", "-O1", f"-I{ROOT}/rtl/include", "--top-module", "tb_sx_itr_map",
           "--Mdir", os.path.join(out, "obj"), "-o", "sim",
           os.path.join(ROOT, "rtl", "sx_itr_map.v"), os.path.join(HERE, "tb_sx_itr_map.sv")]
    os.makedirs(os.path.join(out, "obj"), exist_ok=True)
    res = subprocess.run(cmd, capture_output=True, text=True)
    if res.returncode != 0:
        sys.stderr.write(res.stdout[-4000:] + res.stderr[-4000:])
        return None
    return os.path.join(out, "obj", "sim")


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------


class Superframe:
    def __init__(self, errors, set_id, base, start, ok=1, bypass=0, done=None, load="nominal"):
        self.errors = errors
        self.load = load
        self.set_id = set_id
        self.base = base
        self.start = start
        self.end = start + SF_WORDS
        self.done = done if done is not None else self.end + SYN_TAIL
        self.ok = ok
        self.bypass = bypass


def same_bank_errors(rows, bank, queues):
    """Three errors in each given row, all crossing into one slope bank."""
    errors = set()
    for i in rows:
        picked = 0
        for j in range(1019, 63, -1):
            if ref.slope_row(i, j) % 16 != bank:
                continue
            q = ref.flip_queue(ref.data_address(i, j)[0])
            if queues[q]:
                continue
            queues[q] += 1
            errors.add((i, j))
            picked += 1
            if picked == 3:
                break
    return errors


def burst_errors(rows):
    """Three errors per row, all crossing into slope bank 0, each flip in its own queue."""
    errors = set()
    for i in rows:
        first = 64 + (i - 1 - 64) % 16
        for slot in range(3):
            errors.add((i, first + 64 * (3 * (i % 4) + slot)))
    return errors


def scenario(name, iterations, engines):
    rng = np.random.default_rng({"ber": 11, "flush": 12, "bank": 13, "burst": 14,
                                 "late": 15, "wide": 16, "heavy": 17, "both": 18}[name])
    sfs = []
    if name in ("ber", "wide"):
        count = 4 if name == "ber" else 2
        for k in range(count):
            sfs.append(Superframe(ref.random_errors(rng, 1e-3), k % 2, (16 * k) % 48,
                                  FIRST_START + SF_PITCH * k))
    elif name == "flush":
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 0, FIRST_START, ok=0))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 16, FIRST_START + SF_PITCH,
                              bypass=1))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 32,
                              FIRST_START + 2 * SF_PITCH))
    elif name == "bank":
        # Two rows a bank, so one cycle pushes exactly SX_XQ_PUSH_MAX into each
        queues = collections.Counter()
        errors = set()
        for pair in range(engines // 2):
            errors |= same_bank_errors((2 * pair, 2 * pair + 1), (5 + 4 * pair) % 16, queues)
            errors |= same_bank_errors((300 + 2 * pair, 301 + 2 * pair), (7 + 4 * pair) % 16,
                                     queues)
        sfs.append(Superframe(errors, 0, 0, FIRST_START))
    elif name == "burst":
        sfs.append(Superframe(burst_errors(range(0, 256)), 0, 0, FIRST_START, load="burst"))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 16, FIRST_START + SF_PITCH))
    elif name == "heavy":
        # Leaves uncorrectable rows for the final scan
        sfs.append(Superframe(ref.random_errors(rng, 6e-3), 0, 0, FIRST_START, load="heavy"))
    elif name == "late":
        read = -(-512 // engines)
        half = read + HALF_DRAIN
        deadline = FIRST_START - 1 + ITR_DEADLINE
        done = deadline - int((2 * iterations - 2.5) * half)
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 0, FIRST_START, done=done))
        start = FIRST_START + SF_PITCH
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 16, start,
                              done=start - 1 + ITR_DEADLINE - 40))
    elif name == "both":
        # Both sets become pending on one edge. The first superframe's syndromes
        # are held back, and the second one's decision waits behind a line gap,
        # so the older set must be run first and the other one after it.
        start = FIRST_START + SF_PITCH
        ready = start + SF_WORDS + BOTH_GAP
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 0, FIRST_START, done=ready))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 16, start))
        sfs[1].end = ready
    end = max(sf.done for sf in sfs) + 2 * iterations * (-(-512 // engines) + HALF_DRAIN) + 400
    return sfs, end


def write_case(case_dir, sfs, end):
    os.makedirs(case_dir, exist_ok=True)
    with open(os.path.join(case_dir, "events.txt"), "w") as f:
        f.write(f"{len(sfs)} {end}\n")
        for sf in sfs:
            f.write(f"{sf.set_id} {sf.base} {sf.bypass} {sf.ok} {sf.start} {sf.end} "
                    f"{sf.done}\n")
    for k, sf in enumerate(sfs):
        hor, slp = ref.syndromes(sf.errors)
        with open(os.path.join(case_dir, f"syn_{k}.hex"), "w") as f:
            f.write("".join(f"{v:08x}\n" for v in hor + slp))


def read_out(case_dir):
    out = collections.defaultdict(list)
    with open(os.path.join(case_dir, "out.txt")) as f:
        for line in f:
            parts = line.split()
            out[parts[0]].append(parts[1:])
    return out


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, label, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {label} {detail}")


def check_case(tally, tag, name, iterations, engines, sfs, out):
    errs = out.get("ERR", [])
    tally.check(f"{tag} protocol", not errs, " ".join(" ".join(e) for e in errs[:5]))
    stat = out.get("STAT", [])
    tally.check(f"{tag} finished", len(stat) == 1)
    if stat:
        pushed, landed = int(stat[0][0]), int(stat[0][1])
        tally.check(f"{tag} every flip landed once", pushed == landed, f"{pushed} {landed}")

    flips = collections.defaultdict(collections.Counter)
    for k, w, b, c in out.get("FLIP", []):
        flips[int(k)][(int(w), int(b), int(c))] += 1
    syns = collections.defaultdict(dict)
    for k, idx, val in out.get("SYN", []):
        syns[int(k)][int(idx)] = int(val, 16)
    scans = {int(k): (int(h), int(s)) for k, h, s in out.get("SCAN", [])}
    decs = collections.Counter(int(k) for k, _ in out.get("DEC", []))
    drops = collections.Counter()
    for k, n in out.get("DROP", []):
        drops[int(k)] += int(n)
    skips = collections.Counter(int(k[0]) for k in out.get("SKIP", []))
    flushes = len(out.get("FLUSH", []))

    expect_flush = sum(1 for sf in sfs if not sf.ok)
    tally.check(f"{tag} flushed count", flushes == expect_flush, f"{flushes}")

    for k, sf in enumerate(sfs):
        label = f"{tag} sf{k}"
        decoded = sf.ok and not sf.bypass
        if not decoded:
            tally.check(f"{label} not decoded", decs[k] == 0 and not flips[k])
            continue
        tally.check(f"{label} decoded once", decs[k] == 1, f"{decs[k]}")
        got_syn = [syns[k].get(i, -1) for i in range(1024)]

        # Every applied flip reached the data and both syndromes
        residual = set(sf.errors)
        for (w, b, c), n in flips[k].items():
            if n % 2:
                residual ^= {ref.array_bit(w, b)}
        hor, slp = ref.syndromes(residual)
        tally.check(f"{label} syndromes match data", got_syn == hor + slp)
        if k in scans:
            nonzero = (sum(1 for v in got_syn[:512] if v), sum(1 for v in got_syn[512:] if v))
            tally.check(f"{label} scan counts stored words", scans[k] == nonzero,
                        f"{scans[k]} {nonzero}")
        if sf.load == "burst" or (sf.load == "heavy" and drops[k]):
            if sf.load == "burst":
                tally.check(f"{label} refusals counted", drops[k] > 0, f"{drops[k]}")
            print(f"  {label}: {sum(flips[k].values())} flips, {drops[k]} refused, "
                  f"scan {scans.get(k)}")
            continue
        halves = 2 * iterations - skips[k]
        syn, exp_flips, scan, _ = ref.run_schedule(sf.errors, iterations, halves)
        tally.check(f"{label} no refusal", drops[k] == 0, f"{drops[k]}")
        tally.check(f"{label} final syndromes", got_syn == syn[0] + syn[1],
                    f"{sum(1 for a, b in zip(got_syn, syn[0] + syn[1]) if a != b)} differ")
        tally.check(f"{label} applied flips", flips[k] == collections.Counter(exp_flips),
                    f"got {sum(flips[k].values())} expected {len(exp_flips)}")
        if name == "both":
            print(f"  {label}: {skips[k]} halves skipped, scan {scans.get(k)}")
            if k == 0:
                fits = (sf.start - 1 + ITR_DEADLINE - sf.done) // (-(-512 // engines) + HALF_DRAIN)
                tally.check(f"{label} skipped halves", skips[k] == 2 * iterations - fits,
                            f"{skips[k]}")
                tally.check(f"{label} scan skipped", k not in scans)
            else:
                tally.check(f"{label} no skip", skips[k] == 0, f"{skips[k]}")
                tally.check(f"{label} scan", scans.get(k) == scan, f"{scans.get(k)} {scan}")
                order = [int(k) for k, _ in out.get("DEC", [])]
                tally.check(f"{tag} older set first", order == [0, 1], f"{order[:8]}")
        elif name == "late":
            print(f"  {label}: {skips[k]} halves skipped, scan {scans.get(k)}")
            if k == 0:
                tally.check(f"{label} skipped halves", skips[k] == 3, f"{skips[k]}")
                tally.check(f"{label} scan", scans.get(k) == scan, f"{scans.get(k)} {scan}")
            else:
                tally.check(f"{label} all skipped", skips[k] == 2 * iterations and k not in scans)
        else:
            tally.check(f"{label} no skip", skips[k] == 0, f"{skips[k]}")
            tally.check(f"{label} scan", scans.get(k) == scan, f"{scans.get(k)} {scan}")
            print(f"  {label}: {len(sf.errors)} errors, {len(exp_flips)} flips, scan {scan}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

SCENARIOS = {
    (4, 4): ["ber", "flush", "bank", "burst", "late", "heavy", "both"],
    (6, 8): ["wide", "bank", "burst"],
    (3, 3): ["wide"],
}
DEFAULT_PAIRS = "4,4;6,8"


def run_pair(pair, names, build_root, jobs, build_only):
    """Build one parameter pair and run its scenarios, returning the check results."""
    iterations, engines = pair
    tally = Tally()
    sim = build(iterations, engines, build_root, jobs)
    tally.check(f"build i{iterations} e{engines}", sim is not None)
    if sim is None or build_only:
        return tally
    for name in names:
        tag = f"i{iterations}e{engines}-{name}"
        case_dir = os.path.join(build_root, f"i{iterations}_e{engines}", name)
        sfs, end = scenario(name, iterations, engines)
        write_case(case_dir, sfs, end)
        res = subprocess.run([sim, f"+case={case_dir}"], capture_output=True, text=True,
                             timeout=300)
        ok = res.returncode == 0 and os.path.exists(os.path.join(case_dir, "out.txt"))
        tally.check(f"{tag} run", ok, res.stdout[-2000:] + res.stderr[-2000:])
        if ok:
            check_case(tally, tag, name, iterations, engines, sfs, read_out(case_dir))
    return tally


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "itr"))
    parser.add_argument("--pairs", default=DEFAULT_PAIRS)
    parser.add_argument("--jobs", type=int, default=8, help="Verilator build jobs per pair")
    parser.add_argument("--build-only", action="store_true")
    args = parser.parse_args()
    tally = Tally()

    # Reciprocal of 239 used by the data-address map, then the map exhaustively
    tally.check("reciprocal 239", all(((n * 4388) >> 20) == n // 239 for n in range(3824)))
    pairs = [p for p in SCENARIOS
             if args.pairs == "all" or f"{p[0]},{p[1]}" in args.pairs.split(";")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(pairs) + 1) as pool:
        map_job = pool.submit(build_map, args.build, args.jobs)
        jobs = [pool.submit(run_pair, p, SCENARIOS[p], args.build, args.jobs, args.build_only)
                for p in pairs]
        map_sim = map_job.result()
        tally.check("build map", map_sim is not None)
        if map_sim is not None and not args.build_only:
            res = subprocess.run([map_sim], capture_output=True, text=True, timeout=120)
            tally.check("map exhaustive",
                        res.returncode == 0 and "1 passed, 0 failed" in res.stdout,
                        res.stdout[-2000:])
        for job in jobs:
            result = job.result()
            tally.passed += result.passed
            tally.failed += result.failed

    if args.build_only:
        print(f"build: {tally.passed} built, {tally.failed} failed")
    else:
        print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
