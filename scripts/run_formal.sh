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
  "sx_itr_xq cover"
  "sx_dat_fq prove"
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
  "sx_itr own"
)

# Shipped sizes and the cross task of sx_itr, too slow for the main table
long=(
  "sx_itr_xq lanes12"
  "sx_dat_dly g16_trim8"
  "sx_itr cross"
)

# Line interface FIFO and deskew
lif=(
  "sx_lif_afifo prove"
  "sx_lif_afifo depth8"
  "sx_lif_afifo depth16"
  "sx_lif_afifo slices"
  "sx_lif_afifo cover"
  "sx_lif_dsk prove"
  "sx_lif_dsk cover"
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
failed=0
start_all=$(date +%s)

for entry in "${proofs[@]}"; do
  read -r name task <<< "${entry}"
  sby_file="${root}/formal/${name}.sby"
  dir="${work}/${name}_${task}"
  rm -rf "${dir}"

  if [[ ! -f "${sby_file}" ]]; then
    echo "formal: ${name} ${task}: MISSING (${sby_file})"
    failed=$((failed + 1))
    continue
  fi

  start=$(date +%s)
  (cd "${root}/formal" && sby -f -d "${dir}" "${name}.sby" "${task}") > "${dir}.log" 2>&1
  elapsed=$(($(date +%s) - start))

  # The status file holds the verdict. Anything but PASS, or no file at
  # all, fails the run.
  status="MISSING"
  if [[ -f "${dir}/status" ]]; then
    status=$(awk 'NR == 1 { print $1 }' "${dir}/status")
  fi
  if [[ "${status}" != "PASS" ]]; then
    failed=$((failed + 1))
    grep -E "Assert failed|Unreached|summary" "${dir}.log" | sed 's/^/  /' | head -20
  fi
  printf 'formal: %-13s %-18s %-8s %4d s\n' "${name}" "${task}" "${status}" "${elapsed}"
done

total=$(($(date +%s) - start_all))
passed=$((${#proofs[@]} - failed))
echo "formal: ${passed} passed, ${failed} failed, ${total} s"
[[ ${failed} -eq 0 ]]
