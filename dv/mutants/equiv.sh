#!/usr/bin/env bash
# Prove a mutated copy of a module equivalent to the original with Yosys
# Usage: equiv.sh TOP GOLD_ROOT GATE_ROOT [-G NAME=VALUE]... [-blacklist NAME]... FILE...
set -uo pipefail
top=$1
gold_root=$2
gate_root=$3
shift 3
params=()
blacklist=()
while [[ $# -gt 0 && $1 == -* ]]; do
  if [[ $# -lt 2 ]]; then
    echo "equiv: option $1 needs a value"
    exit 2
  fi
  case $1 in
    -G) params+=(-G "$2") ;;
    -blacklist) blacklist+=("$2") ;;
    *)
      echo "equiv: unknown option $1"
      exit 2
      ;;
  esac
  shift 2
done
gold=()
gate=()
for file in "$@"; do
  gold+=("$gold_root/$file")
  # Take a file the mutant copy does not hold from the original tree. A file
  # outside the copy cannot carry the mutation (syn/blocks wrappers).
  if [[ -f $gate_root/$file ]]; then
    gate+=("$gate_root/$file")
  else
    echo "equiv: $file is not in the copy, reading the original"
    gate+=("$gold_root/$file")
  fi
done

# Keep the blacklist in a file of its own because equiv_make reads it from one
make_options=""
if [[ ${#blacklist[@]} -gt 0 ]]; then
  list=$(mktemp)
  trap 'rm -f "$list"' EXIT
  printf '%s\n' "${blacklist[@]}" > "$list"
  make_options="-blacklist $list"
fi

# Match the two netlists flop by flop and prove every output and next state.
# Map memories to flops first because equiv_make cannot pair RAM or FIFO arrays.
echo "equiv: proving $top ${params[*]:-at default parameters}, ${#blacklist[@]} names blacklisted"
yosys -q -p "
  read_slang --top $top ${params[*]} ${gold[*]}; prep -flatten -top $top; memory_map; opt_clean; rename $top gold; design -stash gold
  read_slang --top $top ${params[*]} ${gate[*]}; prep -flatten -top $top; memory_map; opt_clean; rename $top gate; design -stash gate
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
  equiv_make $make_options gold gate equiv; hierarchy -top equiv; async2sync
  equiv_simple -seq 2; equiv_induct -seq 2; equiv_status -assert
"
