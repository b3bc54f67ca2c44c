#!/usr/bin/env bash
# Coverage of the RTL over every listed test
set -u
cov=${1:-build/cov}
jobs=${COV_JOBS:-$(nproc)}
export GQ_COV_DIR=$cov
export GQ_TEST_TIMEOUT=${GQ_TEST_TIMEOUT:-1800}
start=$(date +%s)

rm -rf "$cov/dat" "$cov/logs" "$cov/status"
mkdir -p "$cov/dat" "$cov/logs" "$cov/status"

# Run one test into its own data file and record whether it passed
run_one() {
  local index=$1 harness=$2 test=$3
  shift 3
  local name="${index}_${test}"
  local bin=$GQ_COV_DIR/sim/$harness/V$harness
  local log=$GQ_COV_DIR/logs/$name.log
  local args=()
  local arg
  # Send captures into the coverage folder
  for arg in "$@"; do
    args+=("${arg/#+PCAP=build\//+PCAP=$GQ_COV_DIR/}")
  done
  if [[ ! -x $bin ]]; then
    echo "missing simulation binary $bin" > "$log"
    echo "FAIL  $test ($harness ${args[*]})"
    echo "$test" > "$GQ_COV_DIR/status/$name.fail"
    return
  fi
  local begin=$SECONDS
  timeout "$GQ_TEST_TIMEOUT" "$bin" +TEST="$test" "${args[@]}" \
    +verilator+coverage+file+"$GQ_COV_DIR/dat/$name.dat" > "$log" 2>&1
  local rc=$?
  echo "$((SECONDS - begin)) $harness $test${*:+ $*}" > "$GQ_COV_DIR/status/$name.time"
  if [[ $rc == 0 ]] && grep -qx "1 passed, 0 failed" "$log" && ! grep -q "%Error\|Assertion failed" "$log"; then
    echo "PASS  $test ($harness ${args[*]})"
    touch "$GQ_COV_DIR/status/$name.pass"
  else
    echo "FAIL  $test ($harness ${args[*]}, log: $log)"
    echo "$test" > "$GQ_COV_DIR/status/$name.fail"
  fi
}
export -f run_one

# List every test of every list, numbered so that repeated names stay apart
index=0
: > "$cov/runs.txt"
for list in dv/tests/*_tests.txt; do
  [[ -f $list ]] || continue
  while read -r harness test args; do
    [[ -z ${harness:-} || $harness == \#* ]] && continue
    index=$((index + 1))
    printf '%03d %s %s%s\n' "$index" "$harness" "$test" "${args:+ $args}" >> "$cov/runs.txt"
  done < "$list"
done

# Start the longest tests first, using the times of the previous run
touch "$cov/times.txt"
awk 'FILENAME == ARGV[1] { t = $1; $1 = ""; time[substr($0, 2)] = t; next }
     { key = $2; for (i = 3; i <= NF; i++) key = key " " $i
       print ((key in time) ? time[key] : 100000), $0 }' \
  "$cov/times.txt" "$cov/runs.txt" | sort -s -k1,1nr | cut -d' ' -f2- > "$cov/order.txt"
echo "coverage: running $index tests on $jobs cores"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one < "$cov/order.txt"
cat "$cov"/status/*.time > "$cov/times.txt" 2> /dev/null

# Merge the data of the passing tests
passed=$(find "$cov/status" -name '*.pass' | wc -l)
failed=$(find "$cov/status" -name '*.fail' | wc -l)
echo "coverage: $passed tests passed, $failed failed; failed tests do not count"
data=()
for pass in "$cov"/status/*.pass; do
  [[ -f $pass ]] || continue
  name=$(basename "$pass" .pass)
  [[ -f $cov/dat/$name.dat ]] && data+=("$cov/dat/$name.dat")
done
if [[ ${#data[@]} == 0 ]]; then
  echo "coverage: no coverage data from any passing test"
  exit 1
fi
verilator_coverage --write "$cov/merged.dat" "${data[@]}" || exit 1
echo "coverage: merged ${#data[@]} data files into $cov/merged.dat"

python3 dv/scripts/coverage.py --data "$cov/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --cover dv/tb/gq_cover.sv --report "$cov/uncovered.txt"
status=$?
echo "coverage: wall time $(($(date +%s) - start)) s for the runs and the merge"
exit $status
