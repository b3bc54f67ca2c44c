#!/usr/bin/env bash
# Draw mutant lines of one unit into the mutant table
# Usage: draw.sh UNIT COUNT TEST
set -euo pipefail
unit=$1
count=$2
test=$3
table=dv/mutants/mutants.tsv
seed="grassquit-ptp-mutants-$unit"

# Operators in the order they are tried on a drawn line, old and new text split at @
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  ' + @ - '
  ' - @ + '
  ' < @ <= '
  ' > @ >= '
  "1'b1@1'b0"
  "1'b0@1'b1"
  'if (!@if ('
  " '0;@ '1;"
)

# List candidate lines of the unit's RTL, checkers excluded
candidates() {
  for file in rtl/$unit/*.sv; do
    case $file in *_chk.sv | *_bind.sv) continue ;; esac
    grep -nE " == | != | && | \|\| | \+ | - | < | > |1'b[01]|if \(!| '0;" "$file" \
      | grep -vE "^[0-9]+:\s*(//|localparam|parameter|input|output|typedef|import)" \
      | grep -vE "^[0-9]+:\s*logic " \
      | sed "s|^|$file:|"
  done
}

# Split into control and data lines
control_re="if \(|\? |valid|ready|state|&&|\|\||last|start|== |!= "
mapfile -t control < <(candidates | grep -E "$control_re" | shuf --random-source=<(yes "$seed"))
mapfile -t data < <(candidates | grep -vE "$control_re" | shuf --random-source=<(yes "$seed"))

next_id=$(($(grep -c '^M' "$table" 2>/dev/null || true) + 1))
want_control=$(((count + 1) / 2))
taken=0

add_row() {
  local entry=$1 kind=$2
  local file=${entry%%:*}
  local rest=${entry#*:}
  local line=${rest%%:*}
  local text=${rest#*:}
  local op from to new
  grep -qF "	$file	$line	" "$table" 2>/dev/null && return 1
  for op in "${operators[@]}"; do
    from=${op%%@*}
    to=${op#*@}
    if [[ $text == *"$from"* ]]; then
      new=${text/"$from"/"$to"}
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" \
        "$text" "$new" "$test" >> "$table"
      echo "drew M$(printf %02d $next_id) $file:$line ($kind)"
      next_id=$((next_id + 1))
      return 0
    fi
  done
  return 1
}

for entry in "${control[@]}"; do
  ((taken >= want_control)) && break
  add_row "$entry" control && taken=$((taken + 1))
done
for entry in "${data[@]}" "${control[@]}"; do
  ((taken >= count)) && break
  add_row "$entry" data && taken=$((taken + 1))
done
