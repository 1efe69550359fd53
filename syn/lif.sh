#!/usr/bin/env bash
# =============================================================================
# lif.sh : line interface synthesis and timing on six clocks
# =============================================================================
# usage: syn/lif.sh
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
asap7=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
top=sx_lif_top
syn=$root/build/syn
out=$syn/$top
units=$syn/sx_lif_units
sdc=$root/syn/pnr/sx_lif.sdc
macros="fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46"
export TMPDIR=/tmp
mkdir -p "$out" "$units"
rm -f "$out/lif_summary.txt" "$units/stat.txt"

# -----------------------------------------------------------------------------
# Flat netlist
# -----------------------------------------------------------------------------
# The timing of synth.sh knows clk alone and would leave the lane domains
# unclocked, so it is skipped, and the netlist is timed below on every clock.
rm -f "$out/timing.txt" "$out/sta.tcl" "$out/sta.log"
SX_FILELIST=$root/rtl/sx_lif_top.f SX_SYNTH_TIMING=0 bash "$root/syn/synth.sh" "$top" \
  > "$syn/$top.run.log" 2>&1 || { echo "lif: synthesis failed (see $syn/$top.run.log)" >&2; exit 1; }
rm -f "$out/summary.txt"

# -----------------------------------------------------------------------------
# Cells per unit
# -----------------------------------------------------------------------------
# The same steps with the hierarchy kept, counted before tie cells are
# added. This runs beside the timing below.
files=$(grep -v '^\s*//' "$root/rtl/$top.f" | grep -v '^\s*$' | sed "s|^|$root/|" | tr '\n' ' ')
(
  libs=""
  for lib in "$out"/lib/*.lib; do libs="$libs -liberty $lib"; done
  {
    echo "read_liberty -lib $asap7/lib/NLDM/fakeregfile_128x64.lib"
    echo "read_slang -I $root/rtl/include -I $root/rtl/tables --keep-hierarchy --top $top $files"
    echo "hierarchy -check -top $top"
    echo "synth -top $top"
    echo "opt_clean -purge"
    echo "dfflibmap -liberty $out/lib/SEQ_RVT_SS_nldm_220123.lib"
    echo "abc -D 1875 -script $root/syn/abc.script $libs -dont_use '*x1p*_ASAP7*' -dont_use '*xp*_ASAP7*'"
    echo "opt_clean -purge"
    echo "tee -o $units/stat.txt stat $libs"
  } > "$units/units.ys"
  yosys -q -l "$units/yosys.log" -s "$units/units.ys" > /dev/null
) > "$syn/sx_lif_units.run.log" 2>&1 &
units_job=$!

# -----------------------------------------------------------------------------
# Timing as mapped
# -----------------------------------------------------------------------------
{
  for lib in "$out"/lib/*.lib; do echo "read_liberty $lib"; done
  for m in $macros; do echo "read_liberty $asap7/lib/NLDM/$m.lib"; done
  echo "read_verilog $out/netlist.v"
  echo "link_design $top"
  echo "source $sdc"
  echo "source $root/syn/lif_report.tcl"
  echo "exit"
} > "$out/lif_sta.tcl"
LIF_TIMING=$out/lif_timing.txt sta -no_init -exit "$out/lif_sta.tcl" > "$out/lif_sta.log" 2>&1 || true

# -----------------------------------------------------------------------------
# Timing after repair_design
# -----------------------------------------------------------------------------
# As in repair.sh: a rough placement, fanout repair and timing again, with
# wire capacitance counted as zero, so the figure is optimistic.
{
  echo "read_lef $asap7/lef/asap7_tech_1x_201209.lef"
  echo "read_lef $asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef"
  for m in $macros; do echo "read_lef $asap7/lef/$m.lef"; done
  for lib in "$out"/lib/*.lib; do echo "read_liberty $lib"; done
  for m in $macros; do echo "read_liberty $asap7/lib/NLDM/$m.lib"; done
  echo "read_verilog $out/netlist.v"
  echo "link_design $top"
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7*}"
  echo "source $sdc"
  echo "initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 5 -site asap7sc7p5t"
  echo "source $asap7/openRoad/make_tracks.tcl"
  echo "place_pins -hor_layers M4 -ver_layers M5 -random"
  echo "global_placement -skip_io -density 0.4"
  echo "set_wire_rc -signal -layer M3"
  echo "estimate_parasitics -placement"
  echo "set_max_fanout 16 [current_design]"
  echo "repair_design"
  echo "estimate_parasitics -placement"
  echo "puts \"instances [llength [get_cells *]]\""
  echo "source $root/syn/lif_report.tcl"
  echo "exit"
} > "$out/lif_repair.tcl"
LIF_TIMING=$out/lif_timing_repair.txt openroad -no_init -exit "$out/lif_repair.tcl" \
  > "$out/lif_repair.log" 2>&1 || true

wait "$units_job" || { echo "lif: unit synthesis failed (see $syn/sx_lif_units.run.log)" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
# A negative slack fails the target after the summary is written
status=0
python3 "$root/syn/lif_summary.py" "$out" "$units" > "$out/lif_summary.txt.part" || status=$?
cat "$out/lif_summary.txt.part"
mv "$out/lif_summary.txt.part" "$out/lif_summary.txt"
exit "$status"
