#!/usr/bin/env bash
# =============================================================================
# run.sh : lay out units through the platform flow
# =============================================================================
# usage: syn/pnr/run.sh [UNIT ...]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME is not set}"
export TMPDIR=/tmp
units_mk=$root/syn/pnr/units.mk

# With no argument, every layout unit of both tops. lif stands for the
# line interface units.
names=("$@")
if [ ${#names[@]} -eq 0 ]; then
  names=($(sed -n 's/^SX_TOP_UNITS *:= *//p' "$units_mk") lif)
fi

units=()
for unit in "${names[@]}"; do
  if [ "$unit" = lif ]; then
    units+=($(sed -n 's/^SX_LIF_UNITS *:= *//p' "$units_mk"))
  else
    units+=("$unit")
  fi
done

# -----------------------------------------------------------------------------
# Job limits
# -----------------------------------------------------------------------------
# Units run side by side while their peak memory, as listed in units.mk,
# fits the budget. The largest start first, because they run longest.
cores=${NUM_CORES:-3}
jobs=${PNR_JOBS:-$(( $(nproc) / cores ))}
[ "$jobs" -ge 1 ] || jobs=1
available_gb=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
budget=${PNR_MEM_GB:-$(( available_gb * 3 / 4 ))}

unit_memory() {
  local memory
  memory=$(sed -n "s/^$1_MEM *:= *//p" "$units_mk")
  echo "${memory:-4}"
}

order=$(for unit in "${units[@]}"; do echo "$(unit_memory "$unit") $unit"; done | sort -k1,1nr -k2)

run_unit() {
  local unit=$1
  local work=$root/build/pnr/$unit
  mkdir -p "$work"
  local start=$(date +%s)
  ( cd "$work" && /usr/bin/time -v -o "$work/time.txt" \
      make -f "$FLOW_HOME/Makefile" \
        DESIGN_CONFIG="$root/syn/pnr/config.mk" \
        PNR_UNIT="$unit" \
        WORK_HOME="$work" \
        NUM_CORES="$cores" \
        ${PNR_FLOW_ARGS:-} \
        finish > "$work/flow.log" 2>&1 )
  local status=$?
  echo "seconds $(( $(date +%s) - start ))" > "$work/wall.txt"
  echo "pnr: $unit: flow exit $status"
}

# -----------------------------------------------------------------------------
# Scheduler
# -----------------------------------------------------------------------------
declare -A running_memory=()
used=0

wait_one() {
  local finished
  wait -n -p finished
  used=$(( used - running_memory[$finished] ))
  unset "running_memory[$finished]"
}

echo "pnr: ${#units[@]} units, $jobs at once within $budget GB, $cores cores each"
while read -r memory unit; do
  while [ ${#running_memory[@]} -gt 0 ] &&
        { [ ${#running_memory[@]} -ge "$jobs" ] || [ $(( used + memory )) -gt "$budget" ]; }; do
    wait_one
  done
  echo "pnr: $unit: start, about $memory GB"
  run_unit "$unit" &
  running_memory[$!]=$memory
  used=$(( used + memory ))
done <<< "$order"
while [ ${#running_memory[@]} -gt 0 ]; do
  wait_one
done

python3 "$root/syn/pnr/check.py" "${units[@]}"
