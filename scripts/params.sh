#!/usr/bin/env bash
# =============================================================================
# params.sh : elaborate every ITERATIONS and DEC_ENGINES pair
# =============================================================================
# Each pair must either elaborate or be stopped by the elaboration check, and
# the result must agree with the schedule budget. Prints the legal table.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/params
mkdir -p "$out"
files=$(grep -v '^\s*//' "$root/rtl/sx_top.f" | grep -v '^\s*$' | sed "s|^|$root/|" | tr '\n' ' ')

elaborate() {
  local it=$1 de=$2
  local log=$out/it${it}_de${de}.log
  if verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -I"$root/rtl/include" -I"$root/rtl/tables" \
       $files "$root"/dv/ram_models/*.v --top-module sx_rxc -GITERATIONS="$it" -GDEC_ENGINES="$de" \
       > "$log" 2>&1; then
    echo "$it $de elaborates"
  elif grep -q "sx_itr_illegal_parameter_pair" "$log"; then
    echo "$it $de rejected"
  else
    echo "$it $de error"
  fi
}
export -f elaborate
export root out files

results=$(for it in 2 3 4 5 6; do for de in 2 3 4 5 6 7 8; do echo "$it $de"; done; done |
  xargs -P "$(nproc)" -n 2 bash -c 'elaborate "$0" "$1"' | sort -n)

# Half-iteration drain by DEC_ENGINES, from the table of sx_params.vh
drain_table=($(sed -n 's/^localparam \[63:0\] SX_HALF_DRAIN_TABLE *= *{\(.*\)};/\1/p' \
  "$root/rtl/include/sx_params.vh" | sed "s/8'd//g" | tr ',' ' '))
if [ "${#drain_table[@]}" -ne 8 ]; then
  echo "params: SX_HALF_DRAIN_TABLE not found in sx_params.vh" >&2
  exit 1
fi

fail=0
printf 'ITERATIONS  DEC_ENGINES  budget  result\n'
while read -r it de result; do
  half=$(( (512 + de - 1) / de + drain_table[8 - de] ))
  sched=$(( 2 * it * half + 48 ))
  expect=elaborates
  [ "$sched" -gt 1880 ] && expect=rejected
  mark=""
  if [ "$result" != "$expect" ]; then mark="  MISMATCH (expected $expect)"; fail=$((fail + 1)); fi
  printf '%10s  %11s  %6s  %s%s\n' "$it" "$de" "$sched" "$result" "$mark"
done <<< "$results"
pass=$((35 - fail))
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
