#!/usr/bin/env bash
# Prove a mutated copy of a module equivalent to the original with Yosys
# Usage: equiv.sh TOP GOLD_ROOT GATE_ROOT FILE...
set -uo pipefail
top=$1
gold_root=$2
gate_root=$3
shift 3
gold=()
gate=()
for file in "$@"; do
  gold+=("$gold_root/$file")
  gate+=("$gate_root/$file")
done

# Match the two netlists flop by flop and prove every output and next state
yosys -q -p "
  read_slang --top $top ${gold[*]}; prep -flatten -top $top; rename $top gold; design -stash gold
  read_slang --top $top ${gate[*]}; prep -flatten -top $top; rename $top gate; design -stash gate
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
  equiv_make gold gate equiv; hierarchy -top equiv; async2sync
  equiv_simple -seq 2; equiv_induct -seq 2; equiv_status -assert
"
