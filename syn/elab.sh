#!/usr/bin/env bash
# =============================================================================
# elab.sh : structural checks of the elaborated design
# =============================================================================
# usage: syn/elab.sh [PARAM=VALUE ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/elab
mkdir -p "$out"
tag=$(echo "sx_top $*" | tr ' =' '_-')

params=()
for p in "$@"; do params+=("-G" "$p"); done
files=$(grep -v '^\s*//' "$root/rtl/sx_top.f" | grep -v '^\s*$' | sed "s|^|$root/|" | tr '\n' ' ')

# Macros are black boxes here, as in synthesis
stubs=$root/dv/ram_models
{
  for m in fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
    [ -f "$stubs/$m.v" ] && echo "read_verilog -lib $stubs/$m.v"
  done
  echo "read_slang -I $root/rtl/include -I $root/rtl/tables --top sx_top ${params[*]} $files"
  echo "hierarchy -check -top sx_top"
  echo "proc"
  echo "flatten"
  echo "opt_clean"
  echo "tee -o $out/$tag.check.txt check -assert"
  echo "select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr"
} > "$out/$tag.ys"
TMPDIR=/tmp yosys -q -l "$out/$tag.log" -s "$out/$tag.ys" > /dev/null
echo "elab: $tag: no latch, loop, undriven or multiply driven net"
