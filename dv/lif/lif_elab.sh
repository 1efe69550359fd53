#!/usr/bin/env bash
# =============================================================================
# lif_elab.sh : structural checks of the elaborated line interface
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/lif/elab
mkdir -p "$out"
files=$(grep -v '^\s*//' "$root/rtl/sx_lif_top.f" | grep -v '^\s*$' | sed "s|^|$root/|" | tr '\n' ' ')

# Macros are black boxes here, as in synthesis
{
  echo "read_verilog -lib $root/dv/ram_models/fakeregfile_128x64.v"
  echo "read_slang -I $root/rtl/include -I $root/rtl/tables --top sx_lif_top $files"
  echo "hierarchy -check -top sx_lif_top"
  echo "proc"
  echo "flatten"
  echo "opt_clean"
  echo "tee -o $out/sx_lif_top.check.txt check -assert"
  echo "select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr"
} > "$out/sx_lif_top.ys"
TMPDIR=/tmp yosys -q -l "$out/sx_lif_top.log" -s "$out/sx_lif_top.ys" > /dev/null
echo "elab-lif: sx_lif_top: no latch, loop, undriven or multiply driven net"
