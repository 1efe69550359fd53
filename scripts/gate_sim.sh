#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh : top-level loop test on the sx_top netlist
# =============================================================================
# usage: scripts/gate_sim.sh UNIT...   (units taken from their netlists)
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$root/build/gate/netlist
limit=${GATE_MEM:-12000000000}
min_free=${GATE_MIN_FREE:-6}
jobs=${GATE_JOBS:-2}
superframes=${GATE_SF:-4}
seed=${GATE_SEED:-7}
all_units="sx_csr sx_aln_rx sx_aln_tx sx_enc sx_ilv sx_syn sx_itr sx_dat"
units="$*"

if [ "$(echo $units | tr ' ' '\n' | sort | tr '\n' ' ')" = "$(echo $all_units | tr ' ' '\n' | sort | tr '\n' ' ')" ]; then
  tag=full
else
  tag=mixed-$(echo $units | tr ' ' '+')
fi
out=$root/build/gate/sim_$tag
mkdir -p "$out"

report() {
  awk -F': ' '/Elapsed/ {t=$2} /Maximum resident/ {m=$2} END {printf "gate_sim: %s took %s, %.1f GB peak\n", s, t, m / 1048576}' \
    s="$1" "$2"
}

# Heavy steps start only with room left for the other work on the machine.
check_free() {
  local free
  free=$(free -g | awk '/^Mem/ {print $7}')
  echo "gate_sim: $free GB available before $1"
  if [ "$free" -lt "$min_free" ]; then
    echo "gate_sim: fewer than $min_free GB available, $1 not started" >&2
    exit 1
  fi
}

# -----------------------------------------------------------------------------
# Cell functions
# -----------------------------------------------------------------------------
# Verilator rejects the user primitives of the platform cell models, so the
# cells are written as modules from the functions in their Liberty entries.
# opt_clean drops the unused inverted copy of each flop.
cells=$root/build/gate/cells/asap7_cells.v
if [ ! -s "$cells" ]; then
  mkdir -p "$(dirname "$cells")"
  {
    for lib in "$netlist"/lib/*.lib; do echo "read_liberty -ignore_miss_func $lib"; done
    echo "opt_clean -purge"
    echo "write_verilog -noattr $cells.part"
  } > "$(dirname "$cells")/cells.ys"
  TMPDIR=/tmp yosys -q -s "$(dirname "$cells")/cells.ys" > /dev/null
  mv "$cells.part" "$cells"
fi

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# The glue becomes sx_top_netlist under the shell sx_top_gate.v, and the
# netlist units are renamed, so that an RTL unit can still instantiate the
# RTL of a unit taken from its netlist (sx_enc holds its own sx_ilv and
# sx_syn).
echo "s/^module sx_top(/module sx_top_netlist(/" > "$out/rename.sed"
for unit in $units; do
  [ -s "$root/build/syn/$unit/netlist.v" ] || { echo "gate_sim: no netlist of $unit" >&2; exit 1; }
  if [ ! "$out/$unit.v" -nt "$root/build/syn/$unit/netlist.v" ]; then
    sed "s/^module $unit(/module ${unit}_gate(/" "$root/build/syn/$unit/netlist.v" > "$out/$unit.v"
  fi
  echo "s/^  $unit /  ${unit}_gate /" >> "$out/rename.sed"
done
sed -f "$out/rename.sed" "$netlist/top.v" > "$out/top.v.new"
if cmp -s "$out/top.v.new" "$out/top.v"; then rm "$out/top.v.new"; else mv "$out/top.v.new" "$out/top.v"; fi

sources="$out/top.v"
for unit in $units; do sources="$sources $out/$unit.v"; done
if [ "$tag" != full ]; then
  for file in "$root"/rtl/*.v; do
    case " sx_top sx_rxc sx_rst_sync " in
      *" $(basename "$file" .v) "*) ;;
      *) sources="$sources $file" ;;
    esac
  done
fi

# Only the port checker of sx_top binds to a netlist. The other checkers read
# names inside the RTL units.
checkers=$root/dv/checkers/sx_top_chk.sv
model=$(ls "$root"/dv/model/*.c | grep -v '_cli\.c$')

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
stamp=$(cat $sources "$cells" "$root"/dv/gate/sx_top_gate.v "$root"/dv/tb/*.sv "$root"/dv/tb/*.cpp \
        "$checkers" $model "$root"/dv/model/*.h "$root"/dv/ram_models/*.v | sha256sum | cut -d' ' -f1)
if [ -x "$out/obj/Vsx_top_tb" ] && [ "$(cat "$out/obj/source.sha256" 2>/dev/null)" = "$stamp" ]; then
  echo "gate_sim: build is current"
else
  check_free "the Verilator build"
  rm -rf "$out/obj"
  mkdir -p "$out/obj"

  # The C++ compile runs after Verilator has exited, not under --binary,
  # because the front end would otherwise hold its memory through the compile.
  if ! /usr/bin/time -v -o "$out/build.time" prlimit --as="$limit" \
       verilator --main --exe --timing --assert --x-assign unique --x-initial unique \
         --timescale 1ns/1ps --output-split 20000 --output-split-cfuncs 5000 \
         -Wno-fatal -Wno-lint -Wno-style --quiet-exit -j "$jobs" \
         -I"$root/rtl/include" -I"$root/rtl/tables" \
         -CFLAGS "-I$root/dv/model" \
         --top-module sx_top_tb -Mdir "$out/obj" -o Vsx_top_tb -GITERATIONS=4 -GDEC_ENGINES=4 \
         "$root/dv/tb/sx_tb_pkg.sv" $checkers "$root/dv/tb/sx_top_tb.sv" "$root/dv/gate/sx_top_gate.v" \
         $sources "$cells" "$root"/dv/ram_models/*.v "$root/dv/tb/sx_tb_exit.cpp" $model \
         > "$out/build.log" 2>&1; then
    tail -n 30 "$out/build.log"
    report verilator "$out/build.time" || true
    echo "gate_sim ($tag): build failed (see $out/build.log)" >&2
    exit 1
  fi
  report verilator "$out/build.time"

  if ! /usr/bin/time -v -o "$out/compile.time" prlimit --as="$limit" \
       make -C "$out/obj" -f Vsx_top_tb.mk -j "$jobs" \
         OPT_FAST="${GATE_OPT_FAST:--O1}" OPT_SLOW="${GATE_OPT_SLOW:--O0}" \
         >> "$out/build.log" 2>&1; then
    tail -n 30 "$out/build.log"
    report compile "$out/compile.time" || true
    echo "gate_sim ($tag): build failed (see $out/build.log)" >&2
    exit 1
  fi
  echo "$stamp" > "$out/obj/source.sha256"
  report compile "$out/compile.time"
fi
echo "gate_sim: checkers left out: $(ls "$root"/dv/checkers/*.sv | grep -v sx_top_chk | xargs -n1 basename | tr '\n' ' ')"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
check_free "the run"
set +e
/usr/bin/time -v -o "$out/run.time" prlimit --as="$limit" "$out/obj/Vsx_top_tb" \
  +TARGET_NAME=gate-sim +TEST=loop +SF="$superframes" +CASES="$root/dv/tests/cases" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+error+limit+10000000 \
  > "$out/run.log" 2>&1
rc=$?
set -e
report run "$out/run.time"
grep -E '^(test |compared|superframes|FAIL)' "$out/run.log" || true
tail -n 1 "$out/run.log"
if [ "$rc" != 0 ] || ! tail -n 1 "$out/run.log" | grep -q ' 0 failed$'; then
  echo "gate_sim ($tag): failed (see $out/run.log)" >&2
  exit 1
fi
echo "gate_sim ($tag): passed"
