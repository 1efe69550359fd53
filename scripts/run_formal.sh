#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run SymbiYosys proofs and check every result
# =============================================================================
# usage: scripts/run_formal.sh [--long | --lif | --only <harness>[.<task>]]
set -uo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${root}/build/formal"
export TMPDIR=/tmp

# Proof table: sby file and task. Every task must end in PASS.
proofs=(
  "sx_itr_xq prove"
  "sx_itr_xq engines2"
  "sx_itr_xq cover"
  "sx_dat_fq prove"
  "sx_dat_fq engines2"
  "sx_dat_fq cover"
  "sx_itr_adm prove"
  "sx_itr_adm cover"
  "sx_syn prove"
  "sx_syn cover"
  "sx_dat_dly g4_trim0"
  "sx_dat_dly g4_trim1"
  "sx_dat_dly g4_trim2"
  "sx_dat_dly g4_trim3_words3"
  "sx_dat_dly cover"
  "sx_itr_sched rows32"
  "sx_itr_sched shipped"
  "sx_itr own"
  "sx_itr cross"
  "sx_itr cover"
  "sx_rxc prove"
  "sx_aln_rx prove"
  "sx_aln_rx cover"
)

# Shipped sizes, too slow for the main table
long=(
  "sx_itr_xq lanes12"
  "sx_dat_fq lanes15"
  "sx_dat_dly g16_trim8"
  "sx_itr_xq width41"
  "sx_lif_dsk_frame cover"
)

# Line interface FIFO, deskew, fill and lane lock
lif=(
  "sx_lif_afifo prove"
  "sx_lif_afifo depth8"
  "sx_lif_afifo depth16"
  "sx_lif_afifo slices"
  "sx_lif_afifo tx"
  "sx_lif_afifo tx16"
  "sx_lif_afifo cover"
  "sx_lif_afifo cover_tx"
  "sx_lif_dsk prove"
  "sx_lif_dsk cover"
  "sx_lif_dsk_frame prove"
  "sx_lif_rxm prove"
  "sx_lif_rxm cover"
  "sx_lif_lane prove"
  "sx_lif_lane cover"
)

case "${1:-}" in
  --long) proofs=("${long[@]}") ;;
  --lif) proofs=("${lif[@]}") ;;
  --only)
    # A harness name, or name.task for one task of it
    selected=()
    for entry in "${proofs[@]}" "${long[@]}" "${lif[@]}"; do
      [[ "${entry%% *}" == "${2:-}" || "${entry/ /.}" == "${2:-}" ]] && selected+=("${entry}")
    done
    if [[ ${#selected[@]} -eq 0 ]]; then
      echo "run_formal: no proof named ${2:-}" >&2
      exit 1
    fi
    proofs=("${selected[@]}")
    ;;
  "") ;;
  *)
    echo "usage: $0 [--long | --lif | --only <harness>[.<task>]]" >&2
    exit 1
    ;;
esac

for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla yices-smt2; do
  if ! command -v "${tool}" > /dev/null; then
    echo "run_formal: ${tool} not found" >&2
    exit 1
  fi
done

mkdir -p "${work}"

# A quarter of the jobs, because the proofs share the machine with the rest
# of make ci and each task has a wall-clock limit of 1,200 s
cores=${SX_JOBS:-$(nproc)}
jobs=${FORMAL_JOBS:-$((cores / 4 > 0 ? cores / 4 : 1))}
start_all=$(date +%s)

# One proof: writes "status seconds" to DIR.result. Anything but PASS in the
# status file, or no file at all, fails the run.
prove() {
  local name=$1
  local task=$2
  local dir="${work}/${name}_${task}"
  local start
  local status="MISSING"
  rm -rf "${dir}" "${dir}.result"
  start=$(date +%s)
  (cd "${root}/formal" && sby -f -d "${dir}" "${name}.sby" "${task}") > "${dir}.log" 2>&1
  if [[ -f "${dir}/status" ]]; then
    status=$(awk 'NR == 1 { print $1 }' "${dir}/status")
  fi
  echo "${status} $(($(date +%s) - start))" > "${dir}.result"
}

# The longest proofs start first, in order of their time
longest=(
  "sx_dat_fq prove"
  "sx_itr_adm prove"
  "sx_itr_xq prove"
  "sx_dat_fq engines2"
  "sx_itr cross"
  "sx_itr own"
)

is_listed() {
  local entry
  local wanted=$1
  shift
  for entry in "$@"; do
    [[ "${entry}" == "${wanted}" ]] && return 0
  done
  return 1
}

launch=()
for entry in "${longest[@]}"; do
  if is_listed "${entry}" "${proofs[@]}"; then
    launch+=("${entry}")
  fi
done
for entry in "${proofs[@]}"; do
  if ! is_listed "${entry}" "${longest[@]}"; then
    launch+=("${entry}")
  fi
done

for entry in "${launch[@]}"; do
  read -r name task <<< "${entry}"
  [[ -f "${root}/formal/${name}.sby" ]] || continue
  while [[ $(jobs -rp | wc -l) -ge ${jobs} ]]; do
    wait -n || true
  done
  prove "${name}" "${task}" &
done
wait

# -----------------------------------------------------------------------------
# Results in table order
# -----------------------------------------------------------------------------
failed=0
for entry in "${proofs[@]}"; do
  read -r name task <<< "${entry}"
  sby_file="${root}/formal/${name}.sby"
  dir="${work}/${name}_${task}"

  if [[ ! -f "${sby_file}" ]]; then
    echo "formal: ${name} ${task}: MISSING (${sby_file})"
    failed=$((failed + 1))
    continue
  fi

  status="MISSING"
  elapsed=0
  if [[ -s "${dir}.result" ]]; then
    read -r status elapsed < "${dir}.result"
  fi
  if [[ "${status}" != "PASS" ]]; then
    failed=$((failed + 1))
    grep -E "Assert failed|Unreached|summary" "${dir}.log" | sed 's/^/  /' | head -20
  fi
  printf 'formal: %-13s %-18s %-8s %4d s\n' "${name}" "${task}" "${status}" "${elapsed}"
done

total=$(($(date +%s) - start_all))
passed=$((${#proofs[@]} - failed))
echo "formal: ${passed} passed, ${failed} failed, ${total} s, ${jobs} at a time"
[[ ${failed} -eq 0 ]]
