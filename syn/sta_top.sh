#!/usr/bin/env bash
# =============================================================================
# sta_top.sh : whole-design timing from the unit netlists
# =============================================================================
# usage: syn/sta_top.sh [--repaired]   (after syn/synth.sh of every unit below)
# SX_SYN_DIR points to another build/syn folder holding the unit netlists.
# --repaired links the netlists buffered by syn/repair.sh instead of the
# netlists as mapped.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
syn=${SX_SYN_DIR:-$root/build/syn}
netlist=netlist.v
stat=stat.txt
out=$root/build/syn/sx_top_linked
if [ "${1:-}" = --repaired ]; then
  netlist=netlist_repair.v
  stat=repair_stat.txt
  out=$root/build/syn/sx_top_linked_repair
elif [ -n "${1:-}" ]; then
  echo "usage: syn/sta_top.sh [--repaired]" >&2
  exit 1
fi
mkdir -p "$out/lib"
rm -f "$out/summary.txt"

units="sx_csr sx_aln_rx sx_aln_tx sx_enc sx_ilv sx_syn sx_itr sx_dat"
macros="fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46"

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
for unit in $units; do
  for file in $netlist $stat; do
    if [ ! -s "$syn/$unit/$file" ]; then
      echo "sta_top: $syn/$unit/$file is missing" >&2
      exit 1
    fi
  done
done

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
macro_libs=()
for name in $macros; do macro_libs+=("$platform/lib/NLDM/$name.lib"); done

files=$(grep -v '^\s*//' "$root/rtl/sx_top.f" | grep -v '^\s*$' | sed "s|^|$root/|" | tr '\n' ' ')

# -----------------------------------------------------------------------------
# Structural top with the units as black boxes
# -----------------------------------------------------------------------------
{
  for lib in "${macro_libs[@]}"; do echo "read_liberty -lib $lib"; done
  echo "read_slang -I $root/rtl/include -I $root/rtl/tables --top sx_top $(printf -- '--blackboxed-module %s ' $units) $files"
  echo "hierarchy -check -top sx_top"
  echo "synth -top sx_top"
  echo "dfflibmap -liberty $out/lib/SEQ_RVT_SS_nldm_220123.lib"
  echo "abc -D 1875 $(printf -- '-liberty %s ' "${libs[@]}") -dont_use '*x1p*_ASAP7*' -dont_use '*xp*_ASAP7*'"
  echo "opt_clean -purge"
  echo "hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
  echo "tee -o $out/top_stat.txt stat $(printf -- '-liberty %s ' "${libs[@]}")"
  echo "write_verilog -noattr $out/top.v"
} > "$out/top.ys"
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -s "$out/top.ys" > /dev/null

# The unit netlists were built with these same values, so the parameter
# lists on the black boxes are dropped for the netlist reader.
perl -0pi -e 's/(\n  sx_\w+) #\(.*?\n  \)/$1/gs' "$out/top.v"

# -----------------------------------------------------------------------------
# Linked timing at the slow corner
# -----------------------------------------------------------------------------
# The unit SDC sets the clock and the port budgets at the chip pins, and
# rst_n is timed into the synchronizer like any input. The synchronized
# reset (net rst_sync_n) is cut, because it is unbuffered here and feeds
# only asynchronous reset pins, whose recovery and removal the unit layouts
# check.
{
  for lib in "${libs[@]}" "${macro_libs[@]}"; do echo "read_liberty $lib"; done
  for unit in $units; do echo "read_verilog $syn/$unit/$netlist"; done
  echo "read_verilog $out/top.v"
  echo "link_design sx_top"
  echo "source $root/syn/pnr/sx.sdc"
  echo "set sx_units {$units}"
  cat <<'TCL'
set_false_path -through [get_pins -of_objects [get_nets rst_sync_n] -filter "direction == output"]

set sx_instances {}
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  if {[lsearch -exact $sx_units $ref] >= 0} {
    lappend sx_instances [list [get_full_name $cell] $ref]
  }
}

report_checks -path_delay max -group_path_count 1 -format full > $::env(SX_OUT)/timing_top.txt
puts "section design"
puts "design [sta::worst_slack -max]"

puts "section units"
foreach entry $sx_instances {
  lassign $entry name ref
  puts "unit $name $ref"
  set cells [get_cells -quiet $name/*]
  if {[llength $cells] > 0} {
    report_checks -path_delay max -to $cells -group_path_count 1 -format summary
  }
}
puts "section end"
TCL
  echo "exit"
} > "$out/sta.tcl"
SX_OUT=$out sta -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1 || true

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
SX_STAT=$stat python3 "$root/syn/sta_top_summary.py" "$syn" "$out" $units
