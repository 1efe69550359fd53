#!/usr/bin/env python3
# =============================================================================
# run_enc.py : build and run the encoder unit tests
# =============================================================================
"""Builds the encoder testbench under Verilator and runs every test.

Usage: run_enc.py [TEST ...]   (default: every test but overdue)

The overdue test is run by its own make target, outside CI, because an
assertion of the encoder checker does not yet allow for late superframes.
"""

import concurrent.futures
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
BUILD = os.path.join(ROOT, "build", "enc")
OBJ = os.path.join(BUILD, "obj")
BUILD_JOBS = int(os.environ.get("ENC_BUILD_JOBS", os.cpu_count() or 2))
SIM_JOBS = int(os.environ.get("ENC_SIM_JOBS", 6))

sys.path.insert(0, HERE)
import sx_enc_ref  # noqa: E402

TESTS = ["full", "gear", "four_five", "random", "late", "fill", "toggle", "reset", "pause"]

SOURCES = [
    "rtl/sx_enc.v",
    "rtl/sx_enc_solve.v",
    "rtl/sx_enc_par.v",
    "rtl/sx_enc_buf.v",
    "rtl/sx_enc_mux.v",
    "rtl/sx_ilv.v",
    "rtl/sx_ilv_wr.v",
    "rtl/sx_ilv_rd.v",
    "rtl/sx_ilv_store.v",
    "rtl/sx_syn.v",
    "rtl/sx_syn_lane.v",
    "rtl/sx_dat_dly.v",
    "rtl/sx_ram_2p.v",
    "rtl/sx_ram_sp.v",
    "dv/ram_models/fakeram7_256x256.v",
    "dv/ram_models/fakeregfile_32x46.v",
    "dv/ram_models/fakeregfile_64x64.v",
    "dv/ram_models/fakeregfile_128x64.v",
    "dv/checkers/sx_enc_chk.sv",
    "dv/checkers/sx_enc_late_chk.sv",
    "dv/checkers/sx_dat_chk.sv",
    "dv/checkers/sx_dat_dly_chk.sv",
    "dv/units/enc/tb_sx_enc.sv",
]


def build():
    os.makedirs(OBJ, exist_ok=True)
    verilate = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-O3",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--output-split", "4000", "--output-split-cfuncs", "4000",
        "--top-module", "tb_sx_enc",
        "-I" + os.path.join(ROOT, "rtl", "include"),
        "-I" + os.path.join(ROOT, "rtl", "tables"),
        "--Mdir", OBJ, "-o", "tb_sx_enc",
    ] + [os.path.join(ROOT, src) for src in SOURCES]
    compile_cpp = ["make", "-s", "-C", OBJ, "-f", "Vtb_sx_enc.mk", "OPT_FAST=-O1", "OPT_SLOW=-O0"]
    # Under make -j the compile joins the caller's jobserver
    if "--jobserver-auth=" not in os.environ.get("MAKEFLAGS", ""):
        compile_cpp[2:2] = ["-j", str(BUILD_JOBS)]
    for cmd in (verilate, compile_cpp):
        result = subprocess.run(cmd, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            print(result.stdout[-4000:])
            print(result.stderr[-4000:])
            return False
    return True


def run_one(test):
    log = os.path.join(BUILD, f"{test}.log")
    if os.path.exists(log):
        os.remove(log)
    cmd = [os.path.join(OBJ, "tb_sx_enc"), f"+test={test}", f"+log={log}",
           "+verilator+seed+1", "+verilator+rand+reset+2"]
    sim = subprocess.run(cmd, capture_output=True, text=True, check=False,
                         timeout=300)
    lines = [line for line in sim.stdout.splitlines() if line.strip()]
    errors = []
    if sim.returncode != 0:
        errors.append(f"simulation exit {sim.returncode}")
        errors.extend(lines[-8:])
        errors.extend(sim.stderr.splitlines()[-8:])
    elif not os.path.exists(log):
        errors.append("no log written")
    else:
        errors.extend(sx_enc_ref.check_run(log, BUILD))
    return test, lines, errors


def main():
    tests = sys.argv[1:] or TESTS
    os.makedirs(BUILD, exist_ok=True)
    with concurrent.futures.ProcessPoolExecutor(max_workers=1) as solver:
        # The reference B matrix is inverted once while the model compiles
        b_ready = solver.submit(sx_enc_ref.b_matrix, BUILD)
        built = build()
        b_ready.result()
    if not built:
        print("build failed")
        print(f"0 passed, {len(tests)} failed")
        return 1
    passed = failed = 0
    with concurrent.futures.ProcessPoolExecutor(max_workers=SIM_JOBS) as pool:
        for test, lines, errors in pool.map(run_one, tests):
            tb_line = " ".join(line for line in lines
                               if line.startswith(("TB ", "ENC_CHK ", "ENC_BUF_CHK ", "ENC_LATE_CHK ")))
            if errors:
                failed += 1
                print(f"FAIL {test} {tb_line}")
                for message in errors:
                    print(f"  {message}")
            else:
                passed += 1
                print(f"PASS {test} {tb_line}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
