#!/usr/bin/env bash
# =============================================================================
# gate_lif.sh : line interface netlist test and check from X
# =============================================================================
# usage: dv/gate/gate_lif.sh sim|xprop   (after make synth-lif)
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
mode=${1:-}
syn=$root/build/syn/sx_lif_top
out=$root/build/gate/lif_$mode
limit=${GATE_MEM:-12000000000}
min_free=${GATE_MIN_FREE:-6}
jobs=${GATE_JOBS:-2}
test=${GATE_LIF_TEST:-loop}
export TMPDIR=/tmp

case $mode in
  sim | xprop) ;;
  *)
    echo "usage: dv/gate/gate_lif.sh sim|xprop" >&2
    exit 1
    ;;
esac
mkdir -p "$out"

report() {
  awk -F': ' '/Elapsed/ {t=$2} /Maximum resident/ {m=$2} END {printf "gate_lif: %s took %s, %.2f GB peak\n", s, t, m / 1048576}' \
    s="$1" "$2"
}

check_free() {
  local free
  free=$(free -g | awk '/^Mem/ {print $7}')
  echo "gate_lif: $free GB available before $1"
  if [ "$free" -lt "$min_free" ]; then
    echo "gate_lif: fewer than $min_free GB available, $1 not started" >&2
    exit 1
  fi
}

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
# The netlist of make synth-lif must be newer than every source it is built
# from, so that a stale netlist is never taken for the RTL of this tree.
netlist=$syn/netlist.v
rtl=$(grep -v '^\s*//' "$root/rtl/sx_lif_top.f" | grep -v '^\s*$' | sed "s|^|$root/|")
if [ ! -s "$netlist" ]; then
  echo "gate_lif: no netlist, run make synth-lif first" >&2
  exit 1
fi
for file in $rtl "$root"/rtl/include/*.vh "$root/syn/synth.sh"; do
  if [ "$file" -nt "$netlist" ]; then
    echo "gate_lif: $file is newer than the netlist, run make synth-lif again" >&2
    exit 1
  fi
done
if grep -q '^\s*always\|^\s*assign .*[?+]' "$netlist"; then
  echo "gate_lif: the netlist holds behavioural logic" >&2
  exit 1
fi
echo "gate_lif: netlist $(grep -c '_ASAP7_75t_R ' "$netlist") cells, $(grep -c '^\s*fakeregfile_128x64 ' "$netlist") macros"

# -----------------------------------------------------------------------------
# Check from X in Icarus
# -----------------------------------------------------------------------------
if [ "$mode" = xprop ]; then
  cells=${GATE_CELLS:-${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell}
  models=$(ls "$cells"/*RVT*.v)

  defined=$(grep -ho '^module [A-Za-z0-9_]*' $models "$cells/empty.v" | awk '{print $2}' | sort -u)
  missing=0
  for cell in $(grep -o '^  [A-Za-z0-9_]*_ASAP7_75t_R ' "$netlist" | sort -u); do
    if ! echo "$defined" | grep -qx "$cell"; then
      echo "gate_lif: no model of $cell" >&2
      missing=1
    fi
  done
  [ "$missing" = 0 ] || exit 1

  check_free "the Icarus compile"
  if ! /usr/bin/time -v -o "$out/compile.time" prlimit --as="$limit" \
       iverilog -g2005 -o "$out/tb.vvp" "$netlist" $models "$cells/empty.v" \
         "$root"/dv/ram_models/*.v "$root/dv/gate/sx_lif_gate_xprop_tb.v" \
         > "$out/compile.log" 2>&1; then
    tail -n 20 "$out/compile.log"
    exit 1
  fi
  set +e
  /usr/bin/time -v -o "$out/run.time" prlimit --as="$limit" vvp -n "$out/tb.vvp" > "$out/run.log" 2>&1
  rc=$?
  set -e
  report compile "$out/compile.time"
  report run "$out/run.time"
  grep -E '^(PASS|FAIL)' "$out/run.log" | head -n 40 || true
  if [ "$rc" != 0 ] || ! grep -q '^1 passed, 0 failed' "$out/run.log"; then
    echo "gate_lif: xprop failed (see $out/run.log)" >&2
    exit 1
  fi
  echo "gate_lif: xprop passed"
  exit 0
fi

# -----------------------------------------------------------------------------
# Test against the model in Verilator
# -----------------------------------------------------------------------------
# Verilator rejects the user primitives of the platform cell models, so the
# cells are written as modules from the slow-corner Liberty files that the
# netlist was mapped to.
cells=$out/asap7_cells.v
if [ ! -s "$cells" ] || [ "$syn/netlist.v" -nt "$cells" ]; then
  {
    for lib in "$syn"/lib/*.lib; do echo "read_liberty -ignore_miss_func $lib"; done
    echo "opt_clean -purge"
    echo "write_verilog -noattr $cells.part"
  } > "$out/cells.ys"
  yosys -q -s "$out/cells.ys" > /dev/null
  mv "$cells.part" "$cells"
fi

# The lif checkers bind to the RTL units, which the flat netlist no longer
# holds, so the bench runs with its own checks only.
lif=$root/dv/lif
model="$lif/model/sx_lif_model.c $lif/model/sx_lif_chan.c $root/dv/model/sx_model.c \
       $root/dv/model/sx_model_code.c $root/dv/tb/sx_tb_exit.cpp"
packages="$root/dv/tb/sx_tb_pkg.sv $lif/model/sx_lif_model_pkg.sv $lif/tb/sx_lif_tb_pkg.sv"

stamp=$(cat "$netlist" "$cells" $packages "$lif"/tb/*.sv* $model "$lif"/model/*.h "$root"/dv/model/*.h \
        "$root"/dv/ram_models/*.v | sha256sum | cut -d' ' -f1)
if [ -x "$out/obj/Vsx_lif_tb" ] && [ "$(cat "$out/obj/source.sha256" 2>/dev/null)" = "$stamp" ]; then
  echo "gate_lif: build is current"
else
  check_free "the Verilator build"
  rm -rf "$out/obj"
  mkdir -p "$out/obj"
  if ! /usr/bin/time -v -o "$out/build.time" prlimit --as="$limit" \
       verilator --binary --timing --assert --x-assign unique --x-initial unique \
         --timescale 1ps/1fs --output-split 20000 --output-split-cfuncs 5000 \
         -Wno-fatal -Wno-lint -Wno-style --quiet-exit -j "$jobs" \
         -I"$root/rtl/include" -I"$root/rtl/tables" -I"$lif/tb" -CFLAGS "-I$lif/model -I$root/dv/model" \
         -MAKEFLAGS "OPT_FAST=${GATE_OPT_FAST:--O1} OPT_SLOW=${GATE_OPT_SLOW:--O0}" \
         --top-module sx_lif_tb -Mdir "$out/obj" -o Vsx_lif_tb \
         $packages "$lif/tb/sx_lif_tb.sv" "$netlist" "$cells" "$root"/dv/ram_models/*.v $model \
         > "$out/build.log" 2>&1; then
    tail -n 30 "$out/build.log"
    report build "$out/build.time" || true
    echo "gate_lif: build failed (see $out/build.log)" >&2
    exit 1
  fi
  echo "$stamp" > "$out/obj/source.sha256"
  report build "$out/build.time"
fi

check_free "the run"
set +e
/usr/bin/time -v -o "$out/run.time" prlimit --as="$limit" "$out/obj/Vsx_lif_tb" \
  +TEST="$test" +verilator+rand+reset+2 +verilator+seed+11 +verilator+error+limit+10000000 \
  > "$out/run.log" 2>&1
rc=$?
set -e
report run "$out/run.time"
grep -E '^FAIL' "$out/run.log" | head -n 20 || true
grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.log" || true
if [ "$rc" != 0 ] || ! grep -qE '^[0-9]+ passed, 0 failed$' "$out/run.log"; then
  echo "gate_lif: test $test failed on the netlist (see $out/run.log)" >&2
  exit 1
fi
echo "gate_lif: test $test passed on the netlist"
