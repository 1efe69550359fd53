#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : line, branch and cover-point coverage of the CI tests
# =============================================================================
# usage: scripts/run_coverage.sh [TARGET...]
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${root}/build/coverage"
tree="${work}/tree"
data="${work}/data"
cores=${SX_JOBS:-$(nproc)}
jobs=${COVERAGE_JOBS:-$(((cores + 1) / 2))}

# Under make -j the copies share the caller's jobserver, and its other flags
# and variables stay out of the copy. Alone, the cores are split between the
# parallel runs.
MAKEFLAGS=$(grep -oE -- ' (-j[0-9]*|--jobserver-auth=[^ ]+)' <<< " ${MAKEFLAGS:-}" | tr -d '\n' || true)
if [[ "${MAKEFLAGS}" == *--jobserver-auth=* ]]; then
  build_jobs=${COVERAGE_BUILD_JOBS:-${cores}}
else
  build_jobs=${COVERAGE_BUILD_JOBS:-$((cores / jobs > 0 ? cores / jobs : 1))}
fi
export MAKEFLAGS
unset MFLAGS MAKELEVEL

# The copies compile through the cache of this tree
export CCACHE_DIR=${CCACHE_DIR:-${root}/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-${root}}

# Unit tests of make test that simulate the RTL with Verilator, and a subset
# of its top-level tests. test-xprop runs on Icarus and the table, code and
# model checks simulate no RTL, so they are not measured. The top-level
# subset keeps the run near ten minutes: it leaves out tb-top-target4, which
# needs a third build, and the tests that repeat a feature under other gaps.
unit_tests="test-bdc test-bdc-smoke test-ilvsyn test-itr test-dat test-enc test-aln test-csr
  test-xchk"
top_tests="tb-top-loop tb-top-fas_emul tb-top-slip tb-top-burst tb-top-toggle tb-top-reset
  tb-top-gaps-maxgap tb-rxc-bank tb-rxc-miscorr tb-rxc-flush tb-rxc-ones tb-rxc-reset
  tb-rxc-gaps-sfgap tb-rxc-linestop-17000 tb-rxc-linestop-limits tb-top-txlate tb-top-ctrledge"
late_tests=""
all_top_tests="tb-top-loop tb-top-fas_emul tb-top-slip tb-top-burst tb-top-bank tb-top-miscorr
  tb-top-toggle tb-top-reset tb-top-gaps-full tb-top-gaps-maxgap tb-top-gaps-fourfive
  tb-top-target4 tb-rxc-ber tb-rxc-burst tb-rxc-bank tb-rxc-miscorr tb-rxc-flush tb-rxc-ones
  tb-rxc-reset tb-rxc-gaps-full tb-rxc-gaps-nominal tb-rxc-gaps-maxgap tb-rxc-gaps-sfgap
  tb-rxc-linestop-3000 tb-rxc-linestop-17000 tb-rxc-linestop-40000 tb-rxc-linestop-limits
  tb-top-txlate tb-top-ctrledge tb-top-linestop-3000 tb-top-linestop-17000 tb-top-linestop-40000
  tb-top-linestop-limits"

# Line interface bench: the fewest of its tests that reach the line
# interface cover points and the coverage goal. LIF_COVERAGE=0 leaves the
# line interface out, and then its report section fails.
lif_tests="lif-li4-scrchange lif-dup lif-skew-over lif-dsk-ovf lif-li2-slip-0 lif-li2-slip-1
  lif-li2-slip-2 lif-li2-slip-3 lif-rst-lane-0 lif-rst-lane-1 lif-rst-lane-2 lif-rst-lane-3 lif-rst-core
  lif-rst-tx lif-li1-underflow lif-overflow lif-tx-lock lif-skew-late-2 lif-li5-stop"
if [[ "${LIF_COVERAGE:-1}" == "0" ]]; then
  lif_tests=""
fi
read -r -a lif <<< "$(tr '\n' ' ' <<< "${lif_tests}")"

# COVERAGE_TESTS=all runs every top-level test of make test
if [[ $# -gt 0 ]]; then
  tests=("$@")
elif [[ "${COVERAGE_TESTS:-}" == "all" ]]; then
  read -r -a tests <<< "$(tr '\n' ' ' <<< "${unit_tests} ${all_top_tests} ${late_tests}")"
else
  read -r -a tests <<< "$(tr '\n' ' ' <<< "${unit_tests} ${top_tests} ${late_tests}")"
fi
read -r -a late <<< "${late_tests}"

fail() {
  echo "coverage: $1" >&2
  exit 1
}

for tool in git make python3 verilator verilator_coverage; do
  command -v "${tool}" > /dev/null || fail "${tool} not found"
done

start=$(date +%s)
rm -rf "${work}"
mkdir -p "${tree}" "${data}" "${work}/logs"

# -----------------------------------------------------------------------------
# Tree copy with the coverage wrapper first on PATH
# -----------------------------------------------------------------------------

(
  cd "${root}"
  git ls-files --cached --others --exclude-standard -z |
    python3 -c '
import os, sys
names = sys.stdin.buffer.read().split(b"\0")
sys.stdout.buffer.write(b"\0".join(n for n in names if n and os.path.isfile(n)))
' |
    tar --null -T - -cf -
) | tar -xf - -C "${tree}"

export SX_COV_VERILATOR
SX_COV_VERILATOR=$(command -v verilator)
export PATH="${tree}/dv/coverage:${PATH}"
export ITR_JOBS=${build_jobs} DAT_JOBS=${build_jobs} ALN_JOBS=${build_jobs}
export ILVSYN_JOBS=${build_jobs} XCHK_JOBS=${build_jobs} TB_JOBS=${build_jobs}
export ENC_BUILD_JOBS=${build_jobs} ENC_SIM_JOBS=${build_jobs}
export LIF_BUILD_JOBS=${build_jobs}

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# The top-level binaries are built once before their tests fan out
builds=()
for test in "${tests[@]}"; do
  case "${test}" in
    tb-top-target4) builds+=("build-tb-top-target4") ;;
    tb-top-*) builds+=("build-tb-top-loop") ;;
    tb-rxc-*) builds+=("build-tb-rxc-ber") ;;
  esac
done
if [[ ${#builds[@]} -gt 0 ]]; then
  read -r -a builds <<< "$(printf '%s\n' "${builds[@]}" | sort -u | tr '\n' ' ')"
fi

status="${work}/tests.tsv"
: > "${status}"
run_one() {
  local test=$1
  local rc=0
  local begin
  begin=$(date +%s)
  mkdir -p "${data}/${test}"
  SX_COV_DIR="${data}/${test}" make -C "${tree}" --no-print-directory "${test}" \
    > "${work}/logs/${test}.log" 2>&1 || rc=$?
  printf '%s\t%s\t%s\n' "${test}" "${rc}" "$(($(date +%s) - begin))" >> "${status}"
  echo "${test}: exit ${rc}"
}

# A number written into build/coverage/jobs changes the parallel runs while
# the script is running
throttle() {
  if [[ -s "${work}/jobs" ]]; then
    jobs=$(< "${work}/jobs")
  fi
  while [[ $(jobs -rp | wc -l) -ge ${jobs} ]]; do
    wait -n || true
  done
}

for target in "${builds[@]}"; do
  throttle
  run_one "${target}" &
done
for test in "${tests[@]}"; do
  case "${test}" in
    tb-*) continue ;;
  esac
  throttle
  run_one "${test}" &
done
wait
for test in "${tests[@]}"; do
  case "${test}" in
    tb-*) ;;
    *) continue ;;
  esac
  throttle
  run_one "${test}" &
done
wait

# -----------------------------------------------------------------------------
# Line interface bench
# -----------------------------------------------------------------------------

# One instrumented build, then its tests. The CPU time of each run is kept,
# because it is what the line interface adds to the target.
lif_status="${work}/lif_tests.tsv"
: > "${lif_status}"
run_lif() {
  local test=$1
  local rc=0
  local begin
  begin=$(date +%s)
  mkdir -p "${data}/lif/${test}"
  SX_COV_DIR="${data}/lif/${test}" /usr/bin/time -f '%U %S' -o "${work}/logs/${test}.cpu" \
    make -C "${tree}" --no-print-directory "${test}" > "${work}/logs/${test}.log" 2>&1 || rc=$?
  printf '%s\t%s\t%s\t%s\n' "${test}" "${rc}" "$(($(date +%s) - begin))" \
    "$(awk '{ printf "%.1f", $1 + $2 }' "${work}/logs/${test}.cpu" 2> /dev/null)" >> "${lif_status}"
  echo "${test}: exit ${rc}"
}

if [[ ${#lif[@]} -gt 0 ]]; then
  run_lif lif-tb-build
  for test in "${lif[@]}"; do
    throttle
    run_lif "${test}" &
  done
  wait
fi

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

# A failing test keeps its data out of the figures. The late tests are
# merged a second time with the passing ones, so that the report can name a
# cover point they reach.
shopt -s nullglob
passing=()
everything=()
while IFS=$'\t' read -r test rc seconds; do
  files=("${data}/${test}"/*.dat)
  everything+=("${files[@]}")
  [[ ${rc} -eq 0 ]] && passing+=("${files[@]}")
done < "${status}"
[[ ${#passing[@]} -gt 0 ]] || fail "no coverage data written by a passing test"
verilator_coverage --write "${work}/merged.dat" "${passing[@]}" > "${work}/logs/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge, see ${work}/logs/merge.log"
verilator_coverage --write "${work}/merged_all.dat" "${everything[@]}" >> "${work}/logs/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge, see ${work}/logs/merge.log"

lif_files=()
lif_passing=0
while IFS=$'\t' read -r test rc seconds cpu; do
  files=("${data}/lif/${test}"/*.dat)
  if [[ ${rc} -eq 0 && ${#files[@]} -gt 0 ]]; then
    lif_files+=("${files[@]}")
    lif_passing=$((lif_passing + 1))
  fi
done < "${lif_status}"
lif_args=()
if [[ ${#lif_files[@]} -gt 0 ]]; then
  verilator_coverage --write "${work}/lif_merged.dat" "${lif_files[@]}" >> "${work}/logs/merge.log" 2>&1 ||
    fail "verilator_coverage could not merge the line interface data, see ${work}/logs/merge.log"
  lif_args=(--lif-merged "${work}/lif_merged.dat")
fi

elapsed=$(($(date +%s) - start))
python3 "${root}/scripts/coverage_report.py" \
  "${lif_args[@]}" \
  --lif-tests "${lif_status}" \
  --lif-runs "${lif_passing}" \
  --lif-exclusions "${root}/dv/coverage/lif_exclusions.txt" \
  --lif-checker "${root}/dv/checkers/lif/sx_lif_cov.sv" \
  --merged "${work}/merged.dat" \
  --merged-all "${work}/merged_all.dat" \
  --tests "${status}" \
  --late "${late[*]}" \
  --runs "${#passing[@]}" \
  --exclusions "${root}/dv/coverage/exclusions.txt" \
  --checker "${root}/dv/checkers/sx_cov.sv" \
  --seconds "${elapsed}" \
  --report "${work}/report.txt"
