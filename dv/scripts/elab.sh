#!/usr/bin/env bash
# Elaborate the design in Yosys and check its structure
set -euo pipefail
build=${1:-build}
mkdir -p "$build/elab"
files=$(grep -v '^\s*$' rtl/gq_ptp.f | tr '\n' ' ')
log=$build/elab/elab.txt

echo "elab: yosys read_slang on gq_ptp_top"
yosys -q -l "$log" -p "
  read_slang --top gq_ptp_top $files
  hierarchy -check -top gq_ptp_top
  proc
  flatten
  opt_clean
  check -assert -noinit
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
" > /dev/null || { echo "elab: FAILED, see $log"; grep -iE "error|warning" "$log" | head -40; exit 1; }

echo "elab: no latch, combinational loop, undriven or multiply driven net"
