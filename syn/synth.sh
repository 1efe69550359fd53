#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and slow-corner timing of one unit
# =============================================================================
# usage: syn/synth.sh TOP [PARAM=VALUE ...]
set -euo pipefail

top=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
out=$root/build/syn/$top
mkdir -p "$out/lib"
rm -f "$out/netlist.v" "$out/summary.txt"

# Slow-corner cells
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
            SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$platform/lib/NLDM/asap7sc7p5t_$name.lib
  [ -f "$src.gz" ] && src=$src.gz
  dst=$out/lib/$name.lib
  if [ ! -f "$dst" ]; then
    case $src in
      *.gz) gunzip -c "$src" > "$dst" ;;
      *) cp "$src" "$dst" ;;
    esac
  fi
  libs+=("$dst")
done
macros=()
for name in fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  macros+=("$platform/lib/NLDM/$name.lib")
done

params=()
for p in "$@"; do params+=("-G" "$p"); done

files=$(grep -v '^\s*//' "${SX_FILELIST:-$root/rtl/sx_top.f}" | grep -v '^\s*$' | sed "s|^|$root/|" | tr '\n' ' ')

# Yosys. The ABC script buffers and sizes after mapping, because nothing
# else repairs fanout before placement.
{
  for m in "${macros[@]}"; do echo "read_liberty -lib $m"; done
  echo "read_slang -I $root/rtl/include -I $root/rtl/tables --top $top ${params[*]} $files"
  echo "hierarchy -check -top $top"
  echo "synth -top $top -flatten"
  echo "opt_clean -purge"
  echo "dfflibmap -liberty $out/lib/SEQ_RVT_SS_nldm_220123.lib"
  echo "abc -D 1875 -script $root/syn/abc.script $(printf -- '-liberty %s ' "${libs[@]}") -dont_use '*x1p*_ASAP7*' -dont_use '*xp*_ASAP7*'"
  echo "opt_clean -purge"
  echo "hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
  echo "tee -o $out/stat.txt stat $(printf -- '-liberty %s ' "${libs[@]}")"
  echo "write_verilog -noattr $out/netlist.v"
} > "$out/synth.ys"
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -s "$out/synth.ys" > /dev/null

# OpenSTA. A caller that times the netlist with its own constraints sets
# SX_SYNTH_TIMING=0, and only the cell count is reported.
if [ "${SX_SYNTH_TIMING:-1}" = 0 ]; then
  cells=$(awk '$NF == "cells" {n=$1} END {print n}' "$out/stat.txt")
  if ! [[ $cells =~ ^[0-9]+$ ]]; then
    echo "synth: $top: cell count missing (see $out)" >&2
    exit 1
  fi
  printf '%-12s cells %8s  not timed here\n' "$top" "$cells" | tee "$out/summary.txt"
  exit 0
fi

{
  for l in "${libs[@]}" "${macros[@]}"; do echo "read_liberty $l"; done
  echo "read_verilog $out/netlist.v"
  echo "link_design $top"
  echo "create_clock -name clk -period 1875 [get_ports clk]"
  # Uncertainty as in syn/pnr/sx.sdc
  echo "set_clock_uncertainty -setup 50 [get_clocks clk]"
  echo "set_clock_uncertainty -hold 20 [get_clocks clk]"
  echo "set data_in [delete_from_list [all_inputs] [get_ports {clk}]]"
  echo "set_input_delay 0 -clock clk \$data_in"
  echo "set_output_delay 0 -clock clk [all_outputs]"
  echo "set_false_path -from [get_ports rst_n]"
  echo "report_checks -path_delay max -group_path_count 1 -format full > $out/timing.txt"
  echo "puts \"worst_slack [sta::worst_slack -max]\""
  echo "exit"
} > "$out/sta.tcl"
sta -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1 || true

# -----------------------------------------------------------------------------
# Result
# -----------------------------------------------------------------------------
number='^-?[0-9]+(\.[0-9]*)?([eE][-+]?[0-9]+)?$'
cells=$(awk '$NF == "cells" {n=$1} END {print n}' "$out/stat.txt")
slack=$(awk '/^worst_slack/ {print $2}' "$out/sta.log")
if ! [[ $cells =~ ^[0-9]+$ ]] || ! [[ $slack =~ $number ]]; then
  echo "synth: $top: cell count or worst slack missing (see $out)" >&2
  exit 1
fi
printf '%-12s cells %8s  worst slack %10s ps\n' "$top" "$cells" "$slack" | tee "$out/summary.txt"
if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
  echo "synth: $top: negative slack $slack ps (see $out/timing.txt)" >&2
  exit 1
fi
