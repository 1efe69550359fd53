#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the sx_bdc smoke test
# =============================================================================
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
here="${root}/dv/units/bdc_smoke"
build="${root}/build/bdc_smoke"
mkdir -p "${build}"

# Generated tables are a prerequisite
tables="${root}/rtl/tables"
if [[ ! -f "${tables}/sx_gf_tables.vh" ]]; then
  echo "missing ${tables}/sx_gf_tables.vh, run scripts/gen_tables.py first"
  echo "0 passed, 1 failed"
  exit 1
fi

# Vectors
python3 "${here}/gen_vectors.py" "${build}/vectors.txt"

# Build
verilator --binary --timing --assert -O2 --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -Wno-UNUSEDPARAM \
  -I"${root}/rtl/include" -I"${tables}" \
  --top-module tb_sx_bdc_smoke --Mdir "${build}/obj" -o tb_sx_bdc_smoke \
  "${root}/rtl/sx_bdc.v" \
  "${root}/rtl/sx_bdc_loc.v" \
  "${root}/rtl/sx_bdc_pos.v" \
  "${root}/dv/checkers/sx_bdc_chk.sv" \
  "${here}/tb_sx_bdc_smoke.sv" \
  "${root}/dv/tb/sx_tb_exit.cpp"

# Run with a fixed seed for the randomized initial register values
x_seed=7
"${build}/obj/tb_sx_bdc_smoke" +vectors="${build}/vectors.txt" \
  +verilator+seed+${x_seed} +verilator+rand+reset+2 +verilator+error+limit+1000000
