#!/usr/bin/env bash
# =============================================================================
# run.sh : lay out units through the platform flow
# =============================================================================
# usage: syn/pnr/run.sh [UNIT ...]   (PNR_JOBS=1 or 2 runs units side by side)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME is not set}"
export TMPDIR=/tmp

# With no argument, every unit that has passed its layout, smallest first.
# lif stands for the line interface units.
names=("$@")
if [ ${#names[@]} -eq 0 ]; then
  names=(sx_dat_ptr sx_itr_map sx_itr_sched sx_aln_tx sx_dat_dly sx_syn_lane sx_syn_lane_slp
         sx_syn_lane_enc sx_syn_lane_enc_slp sx_itr_scan sx_enc_mux sx_dat_bank sx_csr
         sx_ilv_wr sx_dat_fq sx_itr_adm sx_itr_xq sx_aln_rx sx_enc_solve lif)
fi

units=()
for unit in "${names[@]}"; do
  if [ "$unit" = lif ]; then
    units+=($(sed -n 's/^SX_LIF_UNITS *:= *//p' "$root/syn/pnr/units.mk"))
  else
    units+=("$unit")
  fi
done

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
        NUM_CORES="${NUM_CORES:-3}" \
        ${PNR_FLOW_ARGS:-} \
        finish > "$work/flow.log" 2>&1 )
  local status=$?
  echo "seconds $(( $(date +%s) - start ))" > "$work/wall.txt"
  echo "pnr: $unit: flow exit $status"
}
export -f run_unit
export root

printf '%s\n' "${units[@]}" | xargs -P "${PNR_JOBS:-1}" -I{} bash -c 'run_unit {}'

python3 "$root/syn/pnr/check.py" "${units[@]}"
