#!/usr/bin/env python3
# =============================================================================
# run_itr.py : sx_itr unit tests against the reference schedule
# =============================================================================

import argparse
import collections
import concurrent.futures
import os
import re
import subprocess
import sys

import numpy as np

import itr_ref as ref

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HERE = os.path.dirname(os.path.abspath(__file__))

SF_WORDS = 2040
SYN_LAG = 97
SF_PITCH = 2100
FIRST_START = 100
ALN_LAT = 2

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------


def pair_dir(iterations, engines, rows):
    return f"i{iterations}_e{engines}" + ("" if rows == ref.ROWS else f"_r{rows}")


def build(iterations, engines, rows, build_root, jobs=8):
    out = os.path.join(build_root, pair_dir(iterations, engines, rows))
    os.makedirs(out, exist_ok=True)
    bdc = [os.path.join(ROOT, "rtl", f) for f in ("sx_bdc.v", "sx_bdc_loc.v", "sx_bdc_pos.v")]
    if not os.path.exists(bdc[0]):
        bdc = [os.path.join(HERE, "sx_bdc_model.sv")]
    rtl = [os.path.join(ROOT, "rtl", f) for f in
           ("sx_itr.v", "sx_itr_sched.v", "sx_itr_map.v", "sx_itr_adm.v", "sx_itr_xq.v",
            "sx_itr_scan.v")]
    cmd = ["verilator", "--binary", "--timing", "--assert", "-O1", "--x-assign", "unique",
           "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", str(jobs), "-CFLAGS", "-O0", "--output-split", "5000",
           f"-I{ROOT}/rtl/include", f"-I{ROOT}/rtl/tables",
           f"-GITERATIONS={iterations}", f"-GDEC_ENGINES={engines}", f"-GROWS={rows}",
           "--top-module", "tb_sx_itr", "--Mdir", os.path.join(out, "obj"),
           "-o", "sim", *rtl, *bdc,
           os.path.join(ROOT, "dv", "checkers", "sx_itr_chk.sv"),
           os.path.join(ROOT, "dv", "checkers", "sx_itr_deadline_chk.sv"),
           os.path.join(ROOT, "dv", "checkers", "sx_itr_adm_chk.sv"),
           os.path.join(ROOT, "dv", "checkers", "sx_itr_xq_order_chk.sv"),
           os.path.join(HERE, "tb_sx_itr.sv")]
    os.makedirs(os.path.join(out, "obj"), exist_ok=True)
    res = subprocess.run(cmd, capture_output=True, text=True)
    if res.returncode != 0:
        sys.stderr.write(res.stdout[-4000:] + res.stderr[-4000:])
        return None
    return os.path.join(out, "obj", "sim")


def build_map(build_root, rows=512, jobs=8):
    out = os.path.join(build_root, f"map_r{rows}")
    cmd = ["verilator", "--binary", "--timing", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", str(jobs), "-CFLAGS", "-O1", f"-I{ROOT}/rtl/include", "--top-module", "tb_sx_itr_map",
           f"-GROWS={rows}", "--Mdir", os.path.join(out, "obj"), "-o", "sim",
           os.path.join(ROOT, "rtl", "sx_itr_map.v"), os.path.join(HERE, "tb_sx_itr_map.sv")]
    os.makedirs(os.path.join(out, "obj"), exist_ok=True)
    res = subprocess.run(cmd, capture_output=True, text=True)
    if res.returncode != 0:
        sys.stderr.write(res.stdout[-4000:] + res.stderr[-4000:])
        return None
    return os.path.join(out, "obj", "sim")


def build_adm(build_root, engines, jobs=8):
    out = os.path.join(build_root, f"adm_e{engines}")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-O1", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-j", str(jobs), "-CFLAGS", "-O0", f"-I{ROOT}/rtl/include",
           f"-I{ROOT}/rtl/tables", f"-GDEC_ENGINES={engines}", "--top-module", "tb_sx_itr_adm",
           "--Mdir",
           os.path.join(out, "obj"), "-o", "sim", os.path.join(ROOT, "rtl", "sx_itr_adm.v"),
           os.path.join(ROOT, "dv", "checkers", "sx_itr_adm_chk.sv"),
           os.path.join(HERE, "tb_sx_itr_adm.sv")]
    os.makedirs(os.path.join(out, "obj"), exist_ok=True)
    res = subprocess.run(cmd, capture_output=True, text=True)
    if res.returncode != 0:
        sys.stderr.write(res.stdout[-4000:] + res.stderr[-4000:])
        return None
    return os.path.join(out, "obj", "sim")


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------


def engine_table(name):
    """Entries of a per-DEC_ENGINES table of sx_params.vh, whose low byte is
    the entry of one engine, as a dict by engine count."""
    with open(os.path.join(ROOT, "rtl", "include", "sx_params.vh")) as f:
        table = re.search(name + r"\s*=\s*\{([^}]*)\}", f.read()).group(1)
    entries = [int(v.split("'d")[1]) for v in table.split(",")][::-1]
    return {engines: entries[engines - 1] for engines in range(1, 9)}


def xq_push_max(engines):
    """Write slots of a bank FIFO at DEC_ENGINES engines."""
    return engine_table("SX_XQ_PUSH_TABLE")[min(max(engines, 1), 8)]



class Superframe:
    """Cycles are those at which sx_itr samples: ilv_sf_start at start, word
    2039 at last and the decision at end."""

    def __init__(self, errors, set_id, base, start, ok=1, bypass=0, last=None, end=None,
                 load="nominal", rows=ref.ROWS):
        self.errors = errors
        self.rows = rows
        self.load = load
        self.set_id = set_id
        self.base = base
        self.start = start
        self.last = last if last is not None else start + SF_WORDS - 2
        self.end = end if end is not None else start + SF_WORDS
        self.done = self.last + SYN_LAG
        self.ok = ok
        self.bypass = bypass

    def port_schedule(self, iterations, engines):
        # aln_rx is sampled SX_ALN_RX_LAT edges after line_rx, ilv_sf_start one later
        t0 = self.start - ALN_LAT - 1
        return ref.port_schedule(t0, self.last - ALN_LAT, self.end - ALN_LAT, iterations,
                                 engines, self.rows)

    def flush_cycle(self):
        t0 = self.start - ALN_LAT - 1
        return min(self.end, t0 + ref.RX_FLUSH + ALN_LAT) + 1


def bank_fill_errors(rows, fills, queues):
    """Errors of rows read in one step, at most three a row, crossing into
    each (bank, count) of fills in turn. No flip queue takes more than two."""
    errors = set()
    targets = list(fills)
    for i in rows:
        picked = 0
        for j in range(1019, 63, -1):
            if not targets or picked == 3:
                break
            bank, count = targets[0]
            if ref.slope_row(i, j) % 16 != bank:
                continue
            q = ref.flip_queue(ref.data_address(i, j)[0])
            if queues[q] == 2:
                continue
            queues[q] += 1
            errors.add((i, j))
            picked += 1
            targets[0] = (bank, count - 1)
            if count == 1:
                targets.pop(0)
    assert not targets, f"rows {list(rows)} cannot fill {fills}"
    return errors


def burst_errors(rows):
    """Three errors per row, all crossing into slope bank 0, each flip in its own queue."""
    errors = set()
    for i in rows:
        first = 64 + (i - 1 - 64) % 16
        for slot in range(3):
            errors.add((i, first + 64 * (3 * (i % 4) + slot)))
    return errors


def limit_errors(engines, queue=10, bank=5):
    """Three errors in each row of the last three read steps of both blocks.
    Block 0 rows flip into one queue, block 1 rows cross into one slope bank,
    and no slope row takes more than three errors, so every refused
    correction can be made again in the slope half."""
    errors = set()
    slope_rows = collections.Counter()
    for block, rows in ((0, range(256 - 3 * engines, 256)), (1, range(512 - 3 * engines, 512))):
        for i in rows:
            picked = 0
            for j in range(1019, 63, -1):
                r = ref.slope_row(i, j)
                if slope_rows[r] == 3:
                    continue
                q = ref.flip_queue(ref.data_address(i, j)[0])
                if (block == 0 and q != queue) or (block == 1 and (r % 16 != bank or q == queue)):
                    continue
                errors.add((i, j))
                slope_rows[r] += 1
                picked += 1
                if picked == 3:
                    break
            assert picked == 3
    return errors


def scenario(name, iterations, engines, rows):
    rng = np.random.default_rng({"ber": 11, "flush": 12, "bank": 13, "burst": 14,
                                 "late": 15, "wide": 16, "heavy": 17, "linestop": 18,
                                 "small": 19, "limit": 20}[name])
    sfs = []
    if name in ("ber", "wide"):
        count = 4 if name == "ber" else 2
        for k in range(count):
            sfs.append(Superframe(ref.random_errors(rng, 1e-3, rows), k % 2, (16 * k) % 48,
                                  FIRST_START + SF_PITCH * k, rows=rows))
    elif name == "flush":
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 0, FIRST_START, ok=0))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 16, FIRST_START + SF_PITCH,
                              bypass=1))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 32,
                              FIRST_START + 2 * SF_PITCH))
    elif name == "bank":
        # The corrections of one read step fill the write slots of one bank
        # FIFO after another, so one cycle pushes into every slot of a bank
        slots = xq_push_max(engines)
        queues = collections.Counter()
        errors = set()
        for first, bank in ((0, 5), (300, 7)):
            fills = []
            left = 3 * engines
            while left:
                fills.append(((bank + 4 * len(fills)) % 16, min(slots, left)))
                left -= fills[-1][1]
            errors |= bank_fill_errors(range(first, first + engines), fills, queues)
        sfs.append(Superframe(errors, 0, 0, FIRST_START))
    elif name == "burst":
        sfs.append(Superframe(burst_errors(range(0, 256)), 0, 0, FIRST_START, load="burst"))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 16, FIRST_START + SF_PITCH))
    elif name == "limit":
        # The last offers of the first half-iteration fill one flip queue and
        # one bank FIFO past their limits, then a clean superframe follows
        sfs.append(Superframe(limit_errors(engines), 0, 0, FIRST_START, load="limit"))
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 16, FIRST_START + SF_PITCH))
    elif name == "heavy":
        # Leaves uncorrectable rows for the final scan
        sfs.append(Superframe(ref.random_errors(rng, 6e-3), 0, 0, FIRST_START, load="heavy"))
    elif name == "late":
        # Decisions held back so that some half-iterations, then all, are skipped
        half = ref.half_cycles(engines)
        left = (2 * iterations - 3) * half + 100
        start = FIRST_START
        end = start - ALN_LAT - 1 + ref.RX_DEADLINE - left - ref.RX_START_LAT + ALN_LAT
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 0, start, end=end))
        start = end + 1
        end = start - ALN_LAT - 1 + ref.RX_DEADLINE - 30 - ref.RX_START_LAT + ALN_LAT
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 16, start, end=end))
    elif name == "linestop":
        # Decision at the flush point, one cycle before it, after a stop longer
        # than 2^14 cycles, then a late last word and a normal superframe
        flush = ref.RX_FLUSH - 1
        start = FIRST_START
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 0, start, end=start + flush))
        start = sfs[-1].end + 1
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 16, start,
                              end=start + flush - 1))
        start = sfs[-1].end + 1
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 32, start, end=start + 20000))
        start = sfs[-1].end + 1
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 1, 0, start, last=start + 4600,
                              end=start + 4601))
        start = sfs[-1].end + 1
        sfs.append(Superframe(ref.random_errors(rng, 1e-3), 0, 16, start))
    elif name == "small":
        # Reduced layout: clean, light and heavy load, then a late decision
        half = ref.half_cycles(engines, rows)
        for k, ber in enumerate((0.0, 1e-3, 4e-3)):
            sfs.append(Superframe(ref.random_errors(rng, ber, rows), k % 2, (16 * k) % 48,
                                  FIRST_START + SF_PITCH * k, load="reduced", rows=rows))
        left = 3 * half + 60
        start = FIRST_START + 3 * SF_PITCH
        end = start - ALN_LAT - 1 + ref.RX_DEADLINE - left - ref.RX_START_LAT + ALN_LAT
        sfs.append(Superframe(ref.random_errors(rng, 1e-3, rows), 1, 0, start, end=end,
                              load="reduced", rows=rows))
    end = max(max(sf.done, sf.end) for sf in sfs) + \
        2 * iterations * ref.half_cycles(engines, rows) + 400
    return sfs, end


def write_case(case_dir, sfs, end):
    os.makedirs(case_dir, exist_ok=True)
    with open(os.path.join(case_dir, "events.txt"), "w") as f:
        f.write(f"{len(sfs)} {end}\n")
        for sf in sfs:
            f.write(f"{sf.set_id} {sf.base} {sf.bypass} {sf.ok} {sf.start} {sf.last} "
                    f"{sf.end} {sf.done}\n")
    for k, sf in enumerate(sfs):
        hor, slp = ref.syndromes(sf.errors, sf.rows)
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

    limit = [int(v) for v in out.get("LIMIT", [["-1"] * 7])[0]]
    print(f"  {tag}: least time left at an offer {limit[0]}, offers at the limits "
          f"(admitted, refused): FIFO room {limit[1:3]}, FIFO write slots {limit[3:5]}, "
          f"flip queue room {limit[5:7]}")
    if name == "bank":
        slots_full = int(out.get("SLOTS", [["0"]])[0][0])
        tally.check(f"{tag} every write slot of a bank FIFO filled in one cycle", slots_full > 0,
                    f"{slots_full}")
    if name == "limit":
        tally.check(f"{tag} FIFO room limit reached on both sides", limit[1] > 0 and limit[2] > 0,
                    f"{limit[1:3]}")
        tally.check(f"{tag} flip queue room limit reached on both sides",
                    limit[5] > 0 and limit[6] > 0, f"{limit[5:7]}")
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
    flushes = sorted(int(c[0]) for c in out.get("FLUSH", []))

    plans = [sf.port_schedule(iterations, engines) for sf in sfs]
    expect_flush = sorted(sf.flush_cycle() for sf, plan in zip(sfs, plans)
                          if not sf.ok or plan is None)
    tally.check(f"{tag} flushes and their cycles", flushes == expect_flush,
                f"{flushes} expected {expect_flush}")

    for k, sf in enumerate(sfs):
        label = f"{tag} sf{k}"
        decoded = sf.ok and not sf.bypass and plans[k] is not None
        if not decoded:
            tally.check(f"{label} not decoded", decs[k] == 0 and not flips[k] and not skips[k])
            continue
        halves, scan_runs = plans[k]
        tally.check(f"{label} decoded once", decs[k] == 1, f"{decs[k]}")
        rows = sf.rows
        got_syn = [syns[k].get(i, -1) for i in range(2 * rows)]

        # Every applied flip reached the data and both syndromes
        residual = set(sf.errors)
        for (w, b, c), n in flips[k].items():
            if n % 2:
                residual ^= {ref.array_bit(w, b, rows)}
        hor, slp = ref.syndromes(residual, rows)
        tally.check(f"{label} syndromes match data", got_syn == hor + slp)
        if k in scans:
            nonzero = (sum(1 for v in got_syn[:rows] if v), sum(1 for v in got_syn[rows:] if v))
            tally.check(f"{label} scan counts stored words", scans[k] == nonzero,
                        f"{scans[k]} {nonzero}")
        expect_skips = 2 * iterations - halves + (0 if scan_runs else 1)
        tally.check(f"{label} skipped steps", skips[k] == expect_skips,
                    f"{skips[k]} expected {expect_skips}")
        # A reduced layout has 2 * rows / 32 flip queues, so heavy load refuses
        if sf.load in ("burst", "limit") or (sf.load in ("heavy", "reduced") and drops[k]):
            if sf.load in ("burst", "limit"):
                tally.check(f"{label} refusals counted", drops[k] > 0, f"{drops[k]}")
            print(f"  {label}: {sum(flips[k].values())} flips, {drops[k]} refused, "
                  f"scan {scans.get(k)}")
            continue
        syn, exp_flips, scan, _ = ref.run_schedule(sf.errors, iterations, halves, rows)
        tally.check(f"{label} no refusal", drops[k] == 0, f"{drops[k]}")
        tally.check(f"{label} final syndromes", got_syn == syn[0] + syn[1],
                    f"{sum(1 for a, b in zip(got_syn, syn[0] + syn[1]) if a != b)} differ")
        tally.check(f"{label} applied flips", flips[k] == collections.Counter(exp_flips),
                    f"got {sum(flips[k].values())} expected {len(exp_flips)}")
        if scan_runs:
            tally.check(f"{label} scan", scans.get(k) == scan, f"{scans.get(k)} {scan}")
        else:
            tally.check(f"{label} scan skipped", k not in scans, f"{scans.get(k)}")
        print(f"  {label}: {len(sf.errors)} errors, {len(exp_flips)} flips, {halves} halves, "
              f"scan {scans.get(k)}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

SCENARIOS = {
    (4, 4, 512): ["ber", "flush", "bank", "burst", "late", "heavy", "linestop", "limit"],
    (6, 8, 512): ["wide", "bank", "burst", "limit", "late"],
    (3, 3, 512): ["wide"],
    (4, 4, 64): ["small"],
    (2, 8, 32): ["small"],
}
DEFAULT_PAIRS = "4,4;6,8"

# The shipped row count and two reduced layouts
MAP_ROWS = (512, 64, 32)

# Admission limits at the smallest and the largest queues the CI pairs use
ADM_ENGINES = (4, 8)


def run_pair(pair, names, build_root, jobs=8, build_only=False):
    """Build one parameter set and run its scenarios, returning the check results."""
    iterations, engines, rows = pair
    tally = Tally()
    sim = build(iterations, engines, rows, build_root, jobs)
    tag_pair = pair_dir(iterations, engines, rows).replace("_", "")
    tally.check(f"build {tag_pair}", sim is not None)
    if sim is None or build_only:
        return tally
    for name in names:
        tag = f"{tag_pair}-{name}"
        case_dir = os.path.join(build_root, pair_dir(iterations, engines, rows), name)
        sfs, end = scenario(name, iterations, engines, rows)
        write_case(case_dir, sfs, end)
        sim_args = os.environ.get("ITR_SIM_ARGS", "").split()
        res = subprocess.run([sim, f"+case={case_dir}", *sim_args], capture_output=True,
                             text=True, timeout=300)
        with open(os.path.join(case_dir, "sim.log"), "w") as log:
            log.write(res.stdout + res.stderr)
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
    parser.add_argument("--workers", type=int, default=0,
                        help="builds and runs at a time, 0 for all at once")
    parser.add_argument("--build-only", action="store_true")
    args = parser.parse_args()
    tally = Tally()

    # Reciprocal of 239 used by the data-address map, then the map exhaustively
    tally.check("reciprocal 239", all(((n * 4388) >> 20) == n // 239 for n in range(3824)))

    # The reference schedule keeps its own copy of the drain
    drain = engine_table("SX_HALF_DRAIN_TABLE")
    tally.check("half-iteration drain of the reference",
                all(ref.HALF_DRAIN[e] == drain[e] for e in range(2, 9)),
                f"{ref.HALF_DRAIN} against {drain}")
    def key(p):
        return f"{p[0]},{p[1]}" + ("" if p[2] == ref.ROWS else f",{p[2]}")

    pairs = [p for p in SCENARIOS if args.pairs == "all" or key(p) in args.pairs.split(";")]
    workers = args.workers or len(pairs) + len(MAP_ROWS) + len(ADM_ENGINES)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        map_jobs = {rows: pool.submit(build_map, args.build, rows, args.jobs) for rows in MAP_ROWS}
        adm_jobs = {engines: pool.submit(build_adm, args.build, engines, args.jobs)
                    for engines in ADM_ENGINES}
        jobs = [pool.submit(run_pair, p, SCENARIOS[p], args.build, args.jobs, args.build_only)
                for p in pairs]
        for rows, map_job in map_jobs.items():
            map_sim = map_job.result()
            tally.check(f"build map {rows} rows", map_sim is not None)
            if map_sim is not None and not args.build_only:
                res = subprocess.run([map_sim], capture_output=True, text=True, timeout=120)
                tally.check(f"map exhaustive {rows} rows",
                            res.returncode == 0 and "1 passed, 0 failed" in res.stdout,
                            res.stdout[-2000:])
        # Admission on the last admitting and first refusing value of every check
        for engines, adm_job in adm_jobs.items():
            adm_sim = adm_job.result()
            tally.check(f"build admission limits e{engines}", adm_sim is not None)
            if adm_sim is not None and not args.build_only:
                res = subprocess.run([adm_sim, *os.environ.get("ITR_SIM_ARGS", "").split()],
                                     capture_output=True, text=True, timeout=120)
                with open(os.path.join(args.build, f"adm_e{engines}", "sim.log"), "w") as log:
                    log.write(res.stdout + res.stderr)
                tally.check(f"admission limits e{engines}",
                            res.returncode == 0 and " 0 failed" in res.stdout,
                            res.stdout[-2000:] + res.stderr[-2000:])
        for job in jobs:
            result = job.result()
            tally.passed += result.passed
            tally.failed += result.failed

    if args.build_only:
        print(f"build: {tally.passed} checks passed, {tally.failed} failed")
    else:
        print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
