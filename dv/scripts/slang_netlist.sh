#!/usr/bin/env bash
# Netlist of the design as slang elaborates it
set -euo pipefail
dir=${1:-build/slang}
mkdir -p "$dir"
files=$(grep -v '^\s*$' rtl/gq_ptp.f | tr '\n' ' ')
log=$dir/yosys.txt

# Write the flattened design with its arrays kept as arrays
echo "slang-sim: yosys read_slang on gq_ptp_top"
yosys -q -l "$log" -p "
  read_slang --top gq_ptp_top $files
  hierarchy -check -top gq_ptp_top
  proc
  flatten
  memory_collect
  bwmuxmap
  opt_clean
  write_verilog -noattr $dir/gq_ptp_top.new.v
" > /dev/null || { echo "slang-sim: yosys FAILED, see $log"; exit 1; }

# Keep an unchanged netlist, so that the harness is not built again
if cmp -s "$dir/gq_ptp_top.new.v" "$dir/gq_ptp_top.v"; then
  rm "$dir/gq_ptp_top.new.v"
  echo "slang-sim: netlist unchanged"
else
  mv "$dir/gq_ptp_top.new.v" "$dir/gq_ptp_top.v"
  echo "slang-sim: netlist written to $dir/gq_ptp_top.v"
fi

# File lists for the harness build: the package for the testbench, the netlist, no checkers
printf '%s\n' rtl/pkg/gq_pkg.sv "$dir/gq_ptp_top.v" > "$dir/gq_ptp.f"
: > "$dir/gq_ptp_chk.f"
