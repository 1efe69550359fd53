#!/usr/bin/env bash
# =============================================================================
# gate_xprop.sh : Icarus run of the sx_top netlist from X
# =============================================================================
# usage: scripts/gate_xprop.sh UNIT...   (units taken from their netlists)
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cells=${GATE_CELLS:-${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell}
limit=${GATE_MEM:-12000000000}
min_free=${GATE_MIN_FREE:-6}
netlist=$root/build/gate/netlist
all_units="sx_csr sx_aln_rx sx_aln_tx sx_enc sx_ilv sx_syn sx_itr sx_dat"
units="$*"

if [ "$(echo $units | tr ' ' '\n' | sort | tr '\n' ' ')" = "$(echo $all_units | tr ' ' '\n' | sort | tr '\n' ' ')" ]; then
  tag=full
else
  tag=mixed-$(echo $units | tr ' ' '+')
fi
out=$root/build/gate/xprop_$tag
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
models=$(ls "$cells"/*RVT*.v)

# The netlist units are renamed, so that an RTL unit can still instantiate
# the RTL of a unit that is taken from its netlist here (sx_enc holds its
# own sx_ilv and sx_syn).
: > "$out/rename.sed"
for unit in $units; do
  [ -s "$root/build/syn/$unit/netlist.v" ] || { echo "gate_xprop: no netlist of $unit" >&2; exit 1; }
  sed "s/^module $unit(/module ${unit}_gate(/" "$root/build/syn/$unit/netlist.v" > "$out/$unit.v"
  echo "s/^  $unit /  ${unit}_gate /" >> "$out/rename.sed"
done
sed -f "$out/rename.sed" "$netlist/top.v" > "$out/top.v"
sources="$out/top.v"
for unit in $units; do sources="$sources $out/$unit.v"; done

if [ "$tag" != full ]; then
  for file in "$root"/rtl/*.v; do
    name=$(basename "$file" .v)
    case " sx_top sx_rxc sx_rst_sync " in
      *" $name "*) ;;
      *) sources="$sources $file" ;;
    esac
  done
fi

# Every cell of the netlist must have a model in the files read.
defined=$(grep -ho '^module [A-Za-z0-9_]*' $models "$cells/empty.v" | awk '{print $2}' | sort -u)
missing=0
for cell in $(cat $sources | grep -o '^  [A-Za-z0-9_]*_ASAP7_75t_R ' | sort -u); do
  if ! echo "$defined" | grep -qx "$cell"; then
    echo "gate_xprop: no model of $cell" >&2
    missing=1
  fi
done
[ "$missing" = 0 ] || exit 1
echo "gate_xprop: cell models from $(echo $models | xargs -n1 basename | tr '\n' ' ')and empty.v"

# -----------------------------------------------------------------------------
# Compile and run
# -----------------------------------------------------------------------------
# The compile starts only with room left for the other work on the machine.
free=$(free -g | awk '/^Mem/ {print $7}')
echo "gate_xprop: $free GB available"
if [ "$free" -lt "$min_free" ]; then
  echo "gate_xprop: fewer than $min_free GB available, compile not started" >&2
  exit 1
fi
/usr/bin/time -v -o "$out/compile.time" prlimit --as="$limit" \
  iverilog -g2005 -I"$root/rtl/include" -I"$root/rtl/tables" -o "$out/tb.vvp" \
  $sources $models "$cells/empty.v" "$root"/dv/ram_models/*.v "$root/dv/gate/sx_gate_xprop_tb.v" \
  > "$out/compile.log" 2>&1 || { tail -n 20 "$out/compile.log"; exit 1; }

set +e
/usr/bin/time -v -o "$out/run.time" prlimit --as="$limit" vvp -n "$out/tb.vvp" > "$out/run.log" 2>&1
rc=$?
set -e

for step in compile run; do
  awk -F': ' '/Elapsed/ {t=$2} /Maximum resident/ {m=$2} END {printf "gate_xprop: %s took %s, %.1f GB peak\n", s, t, m / 1048576}' \
    s="$step" "$out/$step.time"
done
grep -E '^(PASS|FAIL)' "$out/run.log" || true
if [ "$rc" != 0 ] || ! grep -q '^1 passed, 0 failed' "$out/run.log"; then
  echo "gate_xprop ($tag): failed (see $out/run.log)" >&2
  exit 1
fi
echo "gate_xprop ($tag): passed"
