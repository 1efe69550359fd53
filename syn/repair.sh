#!/usr/bin/env bash
# =============================================================================
# repair.sh : fanout repair and timing of a synthesized unit
# =============================================================================
# usage: syn/repair.sh TOP   (after syn/synth.sh TOP)
# Places the netlist roughly, buffers it with repair_design and times it
# again. The wire RC of M3 is not characterised for this platform in
# OpenROAD, so wire capacitance counts as zero and the figure is optimistic.
# The buffered netlist is written beside the mapped one for the linked run
# of syn/sta_top.sh --repaired.
set -euo pipefail

top=$1
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$root/build/syn/$top
asap7=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
macros="fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46"

{
  echo "read_lef $asap7/lef/asap7_tech_1x_201209.lef"
  echo "read_lef $asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef"
  for m in $macros; do echo "read_lef $asap7/lef/$m.lef"; done
  for l in "$dir"/lib/*.lib; do echo "read_liberty $l"; done
  for m in $macros; do echo "read_liberty $asap7/lib/NLDM/$m.lib"; done
  echo "read_verilog $dir/netlist.v"
  echo "link_design $top"
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7*}"
  echo "create_clock -name clk -period 1875 [get_ports clk]"
  # Uncertainty as in syn/pnr/sx.sdc
  echo "set_clock_uncertainty -setup 50 [get_clocks clk]"
  echo "set_clock_uncertainty -hold 20 [get_clocks clk]"
  echo "set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk}]]"
  echo "set_output_delay 0 -clock clk [all_outputs]"
  echo "set_false_path -from [get_ports rst_n]"
  echo "initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 5 -site asap7sc7p5t"
  echo "source $asap7/openRoad/make_tracks.tcl"
  echo "place_pins -hor_layers M4 -ver_layers M5 -random"
  echo "global_placement -skip_io -density 0.4"
  echo "set_wire_rc -signal -layer M3"
  echo "estimate_parasitics -placement"
  echo "set_max_fanout 16 [current_design]"
  echo "repair_design"
  echo "estimate_parasitics -placement"
  echo "report_checks -path_delay max -group_path_count 1 -format full > $dir/timing_repair.txt"
  echo "puts \"worst_slack_repair [sta::worst_slack -max]\""
  echo "write_verilog $dir/netlist_repair.v"
  echo "set stat [open $dir/repair_stat.txt w]"
  echo "puts \$stat \"[llength [get_cells *]] cells\""
  echo "close \$stat"
  echo "exit"
} > "$dir/repair.tcl"
rm -f "$dir/netlist_repair.v" "$dir/repair_stat.txt" "$dir/repair_summary.txt"
openroad -no_init -exit "$dir/repair.tcl" > "$dir/repair.log" 2>&1 || true

number='^-?[0-9]+(\.[0-9]*)?([eE][-+]?[0-9]+)?$'
slack=$(awk '/^worst_slack_repair/ {print $2}' "$dir/repair.log")
if ! [[ $slack =~ $number ]] || [ ! -s "$dir/netlist_repair.v" ] || [ ! -s "$dir/repair_stat.txt" ]; then
  echo "repair: $top: no timing result (see $dir/repair.log)" >&2
  exit 1
fi
printf '%-12s after repair_design  worst slack %10s ps\n' "$top" "$slack" | tee "$dir/repair_summary.txt"
if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
  echo "repair: $top: negative slack $slack ps (see $dir/timing_repair.txt)" >&2
  exit 1
fi
