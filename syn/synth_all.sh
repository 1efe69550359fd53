#!/usr/bin/env bash
# =============================================================================
# synth_all.sh : synthesize and time every unit, then the linked top
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/syn
mkdir -p "$out"

source "$root/syn/units.sh"

# A unit with negative slack as mapped is still repaired, so that the
# linked runs below have every netlist, and it is reported as failed.
synth_unit() {
  local unit=$1
  {
    SX_FILELIST=$out/$unit.f bash "$root/syn/synth.sh" "$unit" || echo "synth: $unit failed"
    if [ -s "$out/$unit/netlist.v" ]; then
      bash "$root/syn/repair.sh" "$unit" || echo "synth: $unit failed after repair_design"
    fi
  } > "$out/$unit.run.log" 2>&1
}
export -f synth_unit
export root out

jobs=${SYNTH_JOBS:-4}
for unit in "${!sx_unit_files[@]}"; do
  echo "${sx_unit_files[$unit]}" | tr ' ' '\n' | grep -v '^$' > "$out/$unit.f"
  echo "$unit"
done | xargs -P "$jobs" -I{} bash -c 'synth_unit {}'

# Whole design, linked from the unit netlists as mapped and again from the
# netlists buffered by repair_design. The flat synthesis of sx_top
# runs only when asked for with SYNTH_FLAT_TOP=1, because it does not finish
# in a working day.
fail=0
if [ "${SYNTH_TOP:-1}" = 1 ]; then
  bash "$root/syn/sta_top.sh" > "$out/sx_top_linked.run.log" 2>&1 || fail=1
  bash "$root/syn/sta_top.sh" --repaired > "$out/sx_top_linked_repair.run.log" 2>&1 || fail=1
fi
if [ "${SYNTH_FLAT_TOP:-0}" = 1 ]; then
  bash "$root/syn/synth.sh" sx_top > "$out/sx_top.run.log" 2>&1 || echo "synth: sx_top failed" >> "$out/sx_top.run.log"
fi

for unit in "${!sx_unit_files[@]}" sx_top; do
  [ "$unit" = sx_top ] && [ "${SYNTH_FLAT_TOP:-0}" != 1 ] && continue
  [ -f "$out/$unit/summary.txt" ] && cat "$out/$unit/summary.txt"
  [ -f "$out/$unit/repair_summary.txt" ] && cat "$out/$unit/repair_summary.txt"
  if [ ! -f "$out/$unit/summary.txt" ] || grep -q failed "$out/$unit.run.log"; then
    echo "synth: $unit: failed or no result (see $out/$unit.run.log)"
    fail=1
  fi
done

if [ "${SYNTH_TOP:-1}" = 1 ]; then
  cat "$out/sx_top_linked.run.log"
  [ -s "$out/sx_top_linked/summary.txt" ] || { echo "synth: linked sx_top: no result"; fail=1; }
  cat "$out/sx_top_linked_repair.run.log"
  [ -s "$out/sx_top_linked_repair/summary.txt" ] ||
    { echo "synth: linked sx_top after repair_design: no result"; fail=1; }
fi
exit "$fail"
