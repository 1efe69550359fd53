#!/usr/bin/env bash
# =============================================================================
# gate_netlist.sh : sx_top netlist linked from the unit netlists
# =============================================================================
# usage: syn/gate_netlist.sh
# GATE_MEM caps the address space of each synthesis run (bytes).
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
syn=$root/build/syn
out=$root/build/gate/netlist
limit=${GATE_MEM:-12000000000}
mkdir -p "$out/logs" "$syn"
source "$root/syn/units.sh"

# One run at a time, because two runs would write the same unit folder.
exec 9> "$syn/.gate_netlist.lock"
if ! flock -n 9; then
  echo "gate_netlist: another run holds $syn/.gate_netlist.lock" >&2
  exit 1
fi

macros="fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46"
macro_reads=$(for m in $macros; do echo "read_liberty -lib $platform/lib/NLDM/$m.lib"; done)
files=$(grep -v '^\s*//' "$root/rtl/sx_top.f" | grep -v '^\s*$' | sed "s|^|$root/|" | tr '\n' ' ')

# Fingerprint of everything a unit netlist is built from
unit_stamp() {
  local unit=$1
  (
    cd "$root"
    sha256sum syn/synth.sh syn/abc.script rtl/include/*.vh rtl/tables/*.vh ${sx_unit_files[$unit]}
  ) | sha256sum | cut -d' ' -f1
}

# -----------------------------------------------------------------------------
# Parameters of every unit instance against the unit's defaults
# -----------------------------------------------------------------------------
# The units are synthesized alone with their defaults, so an instance that
# sx_top or its glue builds with other values cannot be linked.
{
  echo "$macro_reads"
  echo "read_slang -I $root/rtl/include -I $root/rtl/tables --top sx_top $(printf -- '--blackboxed-module %s ' $sx_top_units) $files"
  echo "hierarchy -check -top sx_top"
  echo "write_verilog -noattr $out/instances.v"
} > "$out/instances.ys"
TMPDIR=/tmp yosys -q -l "$out/logs/instances.log" -s "$out/instances.ys" > /dev/null

for unit in $sx_top_units; do
  {
    echo "module sx_gate_default_$unit;"
    echo "  $unit u_unit ();"
    echo "endmodule"
  } > "$out/default_$unit.v"
  unit_files=$(echo ${sx_unit_files[$unit]} | tr ' ' '\n' | sed "s|^|$root/|" | tr '\n' ' ')
  {
    echo "$macro_reads"
    echo "read_slang -I $root/rtl/include -I $root/rtl/tables --top sx_gate_default_$unit --blackboxed-module $unit $unit_files $out/default_$unit.v"
    echo "hierarchy -top sx_gate_default_$unit"
    echo "write_verilog -noattr $out/default_$unit.out.v"
  } > "$out/default_$unit.ys"
  TMPDIR=/tmp yosys -q -l "$out/logs/default_$unit.log" -s "$out/default_$unit.ys" > /dev/null
done
python3 "$root/syn/gate_params.py" "$out" $sx_top_units

# -----------------------------------------------------------------------------
# Structural top with the units as black boxes
# -----------------------------------------------------------------------------
mkdir -p "$out/lib"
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
{
  echo "$macro_reads"
  echo "read_slang -I $root/rtl/include -I $root/rtl/tables --top sx_top $(printf -- '--blackboxed-module %s ' $sx_top_units) $files"
  echo "hierarchy -check -top sx_top"
  echo "synth -top sx_top"
  echo "dfflibmap -liberty ${libs[4]}"
  echo "abc -D 1875 $(printf -- '-liberty %s ' "${libs[@]}") -dont_use '*x1p*_ASAP7*' -dont_use '*xp*_ASAP7*'"
  echo "opt_clean -purge"
  echo "hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L"
  echo "tee -o $out/top_stat.txt stat $(printf -- '-liberty %s ' "${libs[@]}")"
  echo "write_verilog -noattr $out/top.v.new"
} > "$out/top.ys"
TMPDIR=/tmp yosys -q -l "$out/logs/top.log" -s "$out/top.ys" > /dev/null

# The parameters were checked above, so the lists on the black boxes go.
# The file is replaced only when it changes, to keep later builds current.
perl -0pi -e 's/(\n  sx_\w+) #\(.*?\n  \)/$1/gs' "$out/top.v.new"
if cmp -s "$out/top.v.new" "$out/top.v"; then
  rm "$out/top.v.new"
else
  mv "$out/top.v.new" "$out/top.v"
fi

# -----------------------------------------------------------------------------
# Unit netlists
# -----------------------------------------------------------------------------
# One unit at a time, each under an address-space cap so that a run out of
# memory fails alone. A netlist is reused while its fingerprint holds.
for unit in $sx_top_units; do
  dir=$syn/$unit
  stamp=$(unit_stamp "$unit")
  if [ -s "$dir/netlist.v" ] && [ -s "$dir/summary.txt" ] && [ "$(cat "$dir/source.sha256" 2>/dev/null)" = "$stamp" ]; then
    echo "gate_netlist: $unit netlist is current"
    continue
  fi
  rm -f "$dir/source.sha256" "$dir/summary.txt"
  echo "${sx_unit_files[$unit]}" | tr ' ' '\n' | grep -v '^$' > "$syn/$unit.f"
  echo "gate_netlist: synthesizing $unit ($(free -g | awk '/^Mem/ {print $7}') GB available)"
  if ! SX_FILELIST=$syn/$unit.f /usr/bin/time -v -o "$out/logs/synth_$unit.time" \
       prlimit --as="$limit" bash "$root/syn/synth.sh" "$unit" > "$out/logs/synth_$unit.log" 2>&1; then
    echo "gate_netlist: synthesis of $unit failed (see $out/logs/synth_$unit.log)" >&2
    exit 1
  fi
  echo "$stamp" > "$dir/source.sha256"
  awk -F': ' '/Elapsed/ {t=$2} /Maximum resident/ {m=$2} END {printf "gate_netlist: %s took %s, %.1f GB peak\n", u, t, m / 1048576}' \
    u="$unit" "$out/logs/synth_$unit.time"
done

# -----------------------------------------------------------------------------
# Cells of the linked netlist
# -----------------------------------------------------------------------------
netlists="$out/top.v"
for unit in $sx_top_units; do netlists="$netlists $syn/$unit/netlist.v"; done
if ! python3 "$root/syn/gate_cells.py" $netlists --macros $macros > "$out/cells.txt"; then
  grep -v '^cell\|^macro\|^module' "$out/cells.txt" >&2
  echo "gate_netlist: the netlist holds behavioural logic or an unknown cell" >&2
  exit 1
fi
printf 'gate_netlist: %s cell instances of %s types, %s macros\n' \
  "$(awk '$1 == "cell" {n += $3} END {print n}' "$out/cells.txt")" \
  "$(awk '$1 == "cell" {n++} END {print n}' "$out/cells.txt")" \
  "$(awk '$1 == "macro" {n += $3} END {print n}' "$out/cells.txt")"
