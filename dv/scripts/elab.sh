#!/usr/bin/env bash
# Elaborate the design in Yosys and check its structure
set -euo pipefail
build=${1:-build}
mkdir -p "$build/elab"
files=$(grep -v '^\s*$' rtl/gq_ptp.f | tr '\n' ' ')
models=(syn/models/*.v)

# Elaborate one build and check it: name, log, read_slang options, extra check
elab() {
  local name=$1 log=$2 options=$3 extra=$4
  echo "elab: yosys read_slang on gq_ptp_top with $name"
  yosys -q -l "$log" -p "
    read_slang --top gq_ptp_top $options $files
    hierarchy -check -top gq_ptp_top
    proc
    flatten
    opt_clean
    $extra
    check -assert -noinit
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  " > /dev/null 2>&1 || { echo "elab: FAILED on $name, see $log"; grep -iE "error|warning" "$log" | head -40; exit 1; }
  echo "elab: no latch, combinational loop, undriven or multiply driven net with $name"
}

# Flop-array RAMs, as simulated
elab "flop-array RAMs" "$build/elab/elab.txt" "" ""

# RAM macros, as synthesized
# Read the macro models for their ports only and keep every macro a black box, as
# synthesis does with the macros' liberty cells. The select fails if no macro is left.
blackboxes=""
for model in "${models[@]}"; do
  blackboxes+=" --blackboxed-module $(basename "$model" .v)"
done
elab "RAM macros" "$build/elab/elab_macros.txt" "-D GQ_RAM_MACROS $blackboxes ${models[*]}" \
  "select -assert-min 1 t:fakeregfile_*"
