#!/usr/bin/env bash
# Apply each planted test bug of the enabled units to a copy and run its test
set -uo pipefail
build=${1:-build}
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled_units.txt
waived=dv/mutants/waived.txt
# Build two jobs per copy, and allow 3 GB of memory for each copy at once. Two copies run
# even on two cores, so that one copy's Verilator run and test overlap the other's compile.
memory_gb=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
parallel=$(( $(nproc) > 3 ? $(nproc) / 2 : 2 ))
(( parallel > memory_gb / 3 )) && parallel=$(( memory_gb / 3 > 0 ? memory_gb / 3 : 1 ))
parallel=${GQ_MUTANT_JOBS:-$parallel}
root=$(pwd)
work=$root/$build/mutants
mkdir -p "$work"

# Share compiled objects between the copies, whose generated C++ is mostly the same. The
# small files are compiled in eight groups, because each compile loads the whole design's
# headers, which costs seconds. A mutation that changes a header recompiles every group
# anyway. The copies compile without optimization, because their tests stop at the first
# error and so run for seconds, while optimizing the design's C++ costs minutes per build.
split="--output-groups 8 -CFLAGS -O0"
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/$build/ccache CCACHE_BASEDIR=$work CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros
  ccache -z > /dev/null
fi
export split
echo "mutants: $parallel copies at a time${OBJCACHE:+, objects shared through ccache}"

if [[ ! -s $table || ! -s $enabled ]]; then
  echo "mutants: table or enabled unit list missing"
  echo "0 passed, 1 failed"
  exit 1
fi

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 kind=$5 old=$6 new=$7 test=$8
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/formal" "$root/syn" "$root/Makefile" "$copy/"
  local current matches
  current=$(sed -n "${line}p" "$copy/$file")
  if [[ $current != "$old" ]]; then
    # Follow a line that moved, as long as its text is still unique
    matches=$(grep -nxF -- "$old" "$copy/$file" | cut -d: -f1)
    if [[ $(printf '%s\n' "$matches" | grep -c .) != 1 ]]; then
      echo "$id STALE $file:$line no longer holds its text"
      return
    fi
    line=$matches
  fi
  local escaped
  escaped=$(printf '%s' "$new" | sed 's/[&/\]/\\&/g')
  sed -i "${line}s/.*/$escaped/" "$copy/$file"
  # Prove a row listed as equivalent instead of running its test
  local proof
  proof=$(grep -E "^$id " "$root/dv/mutants/equivalent.txt" 2>/dev/null)
  if [[ -n $proof ]]; then
    # shellcheck disable=SC2086
    if bash "$root/dv/mutants/equiv.sh" $(cut -d' ' -f2- <<< "$proof" | sed "s|^\([^ ]*\)|\1 $root $copy|") \
        > "$copy/equiv.txt" 2>&1; then
      echo "$id EQUIVALENT $file:$line (proved, $(cut -d' ' -f2 <<< "$proof"))"
    else
      echo "$id SURVIVED $file:$line (equivalence not proved)"
    fi
    return
  fi
  local harness
  harness=$(awk -v t="$test" '$2 == t {print $1; exit}' "$root"/dv/tests/*_tests.txt)
  if [[ -z $harness ]]; then
    echo "$id NOTEST $test is not listed"
    return
  fi
  if ! make -C "$copy" -s BUILD=build JOBS=2 COVERAGE=0 SIM_EXTRA="$split" "build/sim/$harness.stamp" > "$copy/build.txt" 2>&1; then
    echo "$id NOBUILD $file:$line"
    return
  fi
  local args
  args=$(awk -v t="$test" '$2 == t {for (i = 3; i <= NF; i++) printf "%s ", $i; exit}' "$root"/dv/tests/*_tests.txt)
  # Keep each copy's captures apart, because copies of one test run at once
  args=${args//+PCAP=build\//+PCAP=$copy/build/}
  # shellcheck disable=SC2086
  timeout 600 "$copy/build/sim/$harness/V$harness" +TEST="$test" $args +STOP_AT_ERROR > "$copy/run.txt" 2>&1
  local rc=$?
  if [[ $rc == 124 ]]; then
    echo "$id TIMEOUT $file:$line"
  elif [[ $rc == 0 ]] && grep -qx "1 passed, 0 failed" "$copy/run.txt"; then
    echo "$id SURVIVED $file:$line ($test)"
  else
    echo "$id KILLED $file:$line ($test)"
  fi
}
export -f run_one
export work root

# Run the rows of enabled units, first one row of each harness so that the later copies
# find most objects in the cache
: > "$work/first.txt"
: > "$work/rest.txt"
: > "$work/harnesses.txt"
grep '^M' "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  grep -qx "$unit" "$enabled" || continue
  harness=$(awk -v t="$test" '$2 == t {print $1; exit}' dv/tests/*_tests.txt)
  group=rest
  if grep -qE "^$id " dv/mutants/equivalent.txt; then
    group=first
  elif ! grep -qx "${harness:-none}" "$work/harnesses.txt"; then
    group=first
    echo "${harness:-none}" >> "$work/harnesses.txt"
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$work/$group.txt"
done
rm -f "$work/harnesses.txt"
for group in first rest; do
  xargs -0 -n 8 -P "$parallel" bash -c 'run_one "$@"' _ < "$work/$group.txt"
done | tee "$work/results.txt"

[[ -n ${OBJCACHE:-} ]] && ccache -s | grep -E '^ *(Hits|Misses):' | head -2 | sed 's/^ */mutants: ccache /'
killed=$(grep -cE ' (KILLED|EQUIVALENT) ' "$work/results.txt" || true)
bad=0
while read -r id verdict _; do
  [[ $verdict == KILLED || $verdict == EQUIVALENT ]] && continue
  if [[ -f $waived ]] && grep -qE "^$id " "$waived"; then
    echo "$id $verdict is waived: $(grep -E "^$id " "$waived" | cut -d' ' -f2-)"
    continue
  fi
  bad=$((bad + 1))
done < "$work/results.txt"
echo "$killed passed, $bad failed"
[[ $bad == 0 && $killed -gt 0 ]]
