#!/usr/bin/env python3
# =============================================================================
# elab_itr.py : sx_itr elaboration over every parameter pair
# =============================================================================

import argparse
import concurrent.futures
import os
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HERE = os.path.dirname(os.path.abspath(__file__))

SCHED_BUDGET = 2040 - 160
SCAN_CYCLES = 48

# Half-iteration drain by DEC_ENGINES, SX_HALF_DRAIN_TABLE of sx_params.vh
HALF_DRAIN = {2: 64, 3: 64, 4: 64, 5: 64, 6: 66, 7: 70, 8: 76}

RTL = [os.path.join(ROOT, "rtl", f) for f in
       ("sx_itr.v", "sx_itr_sched.v", "sx_itr_map.v", "sx_itr_adm.v", "sx_itr_xq.v",
        "sx_itr_scan.v")]
STUB = os.path.join(HERE, "sx_bdc_stub.v")
INC = [f"-I{ROOT}/rtl/include", f"-I{ROOT}/rtl/tables"]


def legal(iterations, engines):
    half = -(-512 // engines) + HALF_DRAIN[engines]
    return 2 * iterations * half + SCAN_CYCLES <= SCHED_BUDGET


def verilator(iterations, engines, mdir):
    cmd = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", *INC,
           f"-GITERATIONS={iterations}", f"-GDEC_ENGINES={engines}", "--top-module", "sx_itr",
           "--Mdir", mdir, *RTL, STUB]
    res = subprocess.run(cmd, capture_output=True, text=True)
    return outcome(res)


def yosys(iterations, engines):
    script = (f"read_slang {' '.join(INC)} -G ITERATIONS={iterations} "
              f"-G DEC_ENGINES={engines} --top sx_itr {' '.join(RTL)} {STUB}; "
              "hierarchy -check -top sx_itr")
    res = subprocess.run(["yosys", "-p", script], capture_output=True, text=True,
                         env=dict(os.environ, TMPDIR="/tmp"))
    return outcome(res)


def outcome(res):
    """'elab', 'refused' for the illegal-pair guard, or 'error' for anything else."""
    if res.returncode == 0:
        return "elab"
    if "sx_itr_illegal_parameter_pair" in res.stdout + res.stderr:
        return "refused"
    return "error"


def run(pair, build):
    iterations, engines = pair
    mdir = os.path.join(build, f"elab_i{iterations}_e{engines}")
    return pair, verilator(iterations, engines, mdir), yosys(iterations, engines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "itr"))
    parser.add_argument("--workers", type=int, default=8, help="pairs elaborated at a time")
    args = parser.parse_args()
    build = args.build
    os.makedirs(build, exist_ok=True)
    pairs = [(i, e) for i in range(2, 7) for e in range(2, 9)]
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.workers) as pool:
        results = sorted(pool.map(lambda p: run(p, build), pairs))
    print("ITERATIONS DEC_ENGINES expected verilator   yosys")
    for (iterations, engines), ver, yos in results:
        want = "elab" if legal(iterations, engines) else "refused"
        ok = ver == want and yos == want
        passed += ok
        failed += not ok
        print(f"{iterations:10d} {engines:11d} {want:>8s} {ver:>9s} {yos:>7s}"
              f"{'' if ok else '  MISMATCH'}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
