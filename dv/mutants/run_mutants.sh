#!/usr/bin/env bash
# Run the planted test bugs of the enabled units
set -uo pipefail
build=${1:-build}
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled_units.txt
waived=dv/mutants/waived.txt
# Build with two processes per job, and allow 3 GB of memory for each job at once. Two jobs
# run even on two cores, so that one job's Verilator run or test overlaps another's compile.
memory_gb=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
parallel=$(( $(nproc) > 3 ? $(nproc) / 2 : 2 ))
(( parallel > memory_gb / 3 )) && parallel=$(( memory_gb / 3 > 0 ? memory_gb / 3 : 1 ))
parallel=${GQ_MUTANT_JOBS:-$parallel}
root=$(pwd)
work=$root/$build/mutants
rm -rf "$work"
mkdir -p "$work"

# Share compiled objects between the copies of one harness, whose generated C++ is mostly
# the same. The small files are compiled in eight groups, because each compile loads the
# whole design's headers, which costs seconds. The copies compile without optimization,
# because optimizing the design's C++ costs minutes per build and most tests stop early.
# The servo schema is optimized, because its control and M28 run ten times longer without.
split="--output-groups 8"
optimized="gq_servo_unit_tb"
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/$build/ccache CCACHE_BASEDIR=$work CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros
  ccache -z > /dev/null
fi
export split optimized
echo "mutants: $parallel jobs at a time${OBJCACHE:+, objects shared through ccache}"

if [[ ! -s $table || ! -s $enabled ]]; then
  echo "mutants: table or enabled unit list missing"
  echo "0 passed, 1 failed"
  exit 1
fi

# Copy the tree without its build folder
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/formal" "$root/syn" "$root/Makefile" "$1/"
}

# Look up the harness and the plusargs of a test
harness_of() {
  awk -v t="$1" '$2 == t {print $1; exit}' "$root"/dv/tests/*_tests.txt
}
args_of() {
  awk -v t="$1" '$2 == t {for (i = 3; i <= NF; i++) printf "%s ", $i; exit}' "$root"/dv/tests/*_tests.txt
}

# Run a test binary and name its verdict. Killed means the test failed or its cycle
# watchdog fired. A wall-clock time-out is no kill.
run_test() {
  local binary=$1 test=$2 folder=$3
  shift 3
  local args
  args=$(args_of "$test")
  # Keep each run's captures apart, because runs of one test overlap
  args=${args//+PCAP=build\//+PCAP=$folder/build/}
  # shellcheck disable=SC2086
  timeout 600 "$binary" +TEST="$test" $args +STOP_AT_ERROR "$@" > "$folder/run.txt" 2>&1
  local rc=$?
  if [[ $rc == 124 ]]; then
    echo TIMEOUT
  elif [[ $rc == 0 ]] && grep -qx "1 passed, 0 failed" "$folder/run.txt"; then
    echo SURVIVED
  else
    echo KILLED
  fi
}

# Apply one row to a copy of its own, build its harness there and run its test, or prove
# the row equivalent when equivalent.txt lists it
run_copy() {
  local id=$1 unit=$2 file=$3 line=$4 kind=$5 old=$6 new=$7 test=$8
  local copy=$work/$id
  copy_tree "$copy"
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
  harness=$(harness_of "$test")
  if [[ -z $harness ]]; then
    echo "$id NOTEST $test is not listed"
    return
  fi
  if ! make -C "$copy" -s BUILD=build JOBS=2 COVERAGE=0 SIM_OPT=-O0 SIM_EXTRA="$split" "build/sim/$harness.stamp" > "$copy/build.txt" 2>&1; then
    echo "$id NOBUILD $file:$line"
    return
  fi
  echo "$id $(run_test "$copy/build/sim/$harness/V$harness" "$test" "$copy") $file:$line ($test)"
}

# Build the schema copy of one harness, in which every row that fits is planted behind
# gq_mutant_pkg::active. The outcome is left in a file that the runs wait for.
build_schema() {
  local harness=$1
  local copy=$work/schema/$harness opt=-O0
  [[ " $optimized " == *" $harness "* ]] && opt=-O1
  if make -C "$copy" -s BUILD=build JOBS=2 COVERAGE=0 SIM_OPT=$opt \
      SIM_EXTRA="$split $copy/dv/mutants/gq_mutant_pkg.sv" "build/sim/$harness.stamp" \
      > "$copy/build.txt" 2>&1; then
    grep -h '^sim: \(verilated\|compiled\)' "$copy/build.txt" | sed 's/^sim: \([a-z]*\) /mutants: \1 the schema of /'
    echo built > "$copy/outcome.txt"
  else
    echo "mutants: the $harness schema does not build, its rows run on copies of their own"
    echo failed > "$copy/outcome.txt"
  fi
}

# Run one row, or no row for the control run, on the schema binary of its harness
run_schema() {
  local harness=$1 id=$2
  shift 2
  local copy=$work/schema/$harness
  while [[ ! -s $copy/outcome.txt ]]; do sleep 2; done
  if [[ $id == control ]]; then
    local test=$1 folder=$work/control-$harness
    mkdir -p "$folder"
    if [[ $(<"$copy/outcome.txt") == built ]] \
        && [[ $(run_test "$copy/build/sim/$harness/V$harness" "$test" "$folder") == SURVIVED ]] \
        && grep -qx "mutant: none selected" "$folder/run.txt"; then
      echo "control $harness PASSED ($test with no row selected)"
    else
      echo "control $harness FAILED ($test with no row selected, log $folder/run.txt)"
    fi
    return
  fi
  if [[ $(<"$copy/outcome.txt") != built ]]; then
    run_copy "$id" "$@"
    return
  fi
  local test=$7 place folder=$work/$id verdict
  place=$(awk -v i="$id" '$1 == i && $2 == "schema" {print $3}' "$copy/schema.txt")
  mkdir -p "$folder"
  verdict=$(run_test "$copy/build/sim/$harness/V$harness" "$test" "$folder" "+MUTANT=$id")
  # Count no verdict from a run that did not select its row
  grep -qx "mutant: $id selected" "$folder/run.txt" || verdict=NOSELECT
  echo "$id $verdict $place ($test, schema)"
}

# Dispatch one job of the queue
run_job() {
  case $1 in
    build) build_schema "$2" ;;
    copy) run_copy "${@:2}" ;;
    schema) run_schema "${@:2}" ;;
  esac
}
# Write one job of the queue, padded to ten arguments for xargs
job() {
  local fields=("$@")
  while (( ${#fields[@]} < 10 )); do fields+=(-); done
  printf '%s\0' "${fields[@]}"
}
export -f copy_tree harness_of args_of run_test run_copy build_schema run_schema run_job
export work root

# Sort the rows of enabled units by harness. Equivalent rows are proved on copies.
: > "$work/rows.txt"
: > "$work/copies.txt"
grep '^M' "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  grep -qx "$unit" "$enabled" || continue
  harness=$(harness_of "$test")
  if grep -qE "^$id " dv/mutants/equivalent.txt || [[ -z $harness ]]; then
    job copy "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$work/copies.txt"
  else
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$harness" "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$work/rows.txt"
  fi
done

# Plant the rows of each harness in a schema copy and list the jobs. The rows that do not
# fit run on copies of their own, the first of each harness early to fill the cache.
: > "$work/builds.txt"
: > "$work/runs.txt"
: > "$work/later.txt"
for harness in $(cut -f1 "$work/rows.txt" | awk '!seen[$0]++'); do
  copy=$work/schema/$harness
  copy_tree "$copy"
  echo "mutants: planting the rows of $harness"
  awk -F'\t' -v h="$harness" '$1 == h' "$work/rows.txt" | cut -f2- \
    | python3 dv/mutants/schema.py "$copy" "$harness" > "$copy/schema.txt"
  sed 's/^/  /' "$copy/schema.txt"
  job build "$harness" >> "$work/builds.txt"
  first=1
  while IFS=$'\t' read -r _ id unit file line kind old new test; do
    if grep -qE "^$id schema " "$copy/schema.txt"; then
      job schema "$harness" "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$work/runs.txt"
    elif (( first )); then
      job copy "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$work/copies.txt"
      first=0
    else
      job copy "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$work/later.txt"
    fi
  done < <(awk -F'\t' -v h="$harness" '$1 == h' "$work/rows.txt")

  # Take the control test from the schema's rows, the shortest in the last make test
  control=$(grep -E '^M[0-9]+ schema ' "$copy/schema.txt" | cut -d' ' -f1 \
    | while read -r id; do awk -F'\t' -v i="$id" '$2 == i {print $9}' "$work/rows.txt"; done \
    | awk '!seen[$0]++' | while read -r test; do
        key=$test
        seed=$(args_of "$test" | grep -o '+SEED=[0-9]*' | cut -d= -f2)
        [[ -n $seed ]] && key=${test}_s$seed
        time=$(cut -d' ' -f1 "$build/logs/$key.time" 2>/dev/null)
        echo "${time:-999999} $test"
      done | sort -s -n -k1,1 | head -1)
  if [[ -n $control ]]; then
    if [[ $control == 999999* ]]; then
      echo "mutants: control of $harness is ${control#* }, the first row's test, because make test left no times"
    else
      echo "mutants: control of $harness is ${control#* }, ${control%% *} s in the last make test"
    fi
    job schema "$harness" control "${control#* }" >> "$work/runs.txt"
  fi
done

# Build the schemas and the first copies, then run the rows and the later copies. A run
# waits for the build of its schema.
cat "$work/builds.txt" "$work/copies.txt" "$work/runs.txt" "$work/later.txt" \
  | xargs -0 -n 10 -P "$parallel" bash -c 'run_job "$@"' _ | tee "$work/results.txt"

[[ -n ${OBJCACHE:-} ]] && ccache -s | grep -E '^ *(Hits|Misses):' | head -2 | sed 's/^ */mutants: ccache /'
killed=$(grep -cE '^M[0-9]+ (KILLED|EQUIVALENT) ' "$work/results.txt" || true)
bad=$(grep -c '^control .* FAILED' "$work/results.txt" || true)
while read -r id verdict _; do
  [[ $verdict == KILLED || $verdict == EQUIVALENT ]] && continue
  # Waive only a survivor, never a row that did not build or run
  if [[ $verdict == SURVIVED && -f $waived ]] && grep -qE "^$id " "$waived"; then
    echo "$id $verdict is waived: $(grep -E "^$id " "$waived" | cut -d' ' -f2-)"
    continue
  fi
  bad=$((bad + 1))
done < <(grep '^M' "$work/results.txt")
echo "$killed passed, $bad failed"
[[ $bad == 0 && $killed -gt 0 ]]
