#!/usr/bin/env bash
# Run every listed simulation test and the C header test
set -u
build=${1:-build}
jobs=${GQ_TEST_JOBS:-$(nproc)}
timeout_s=${GQ_TEST_TIMEOUT:-1800}
known_file=dv/tests/known_issues.txt
logs=$build/logs
data=$build/cov/dat
mkdir -p "$logs" "$data"

# Keep the times of the last run for the order, then clear its results
cat "$logs"/*.time > "$build/times.txt" 2> /dev/null
rm -f "$logs"/*.verdict "$logs"/*.time "$data"/*.dat
cp "$build/sim/config.txt" "$logs/config.txt" 2> /dev/null || echo "no build options" > "$logs/config.txt"

is_known() {
  [[ -f $known_file ]] && grep -qE "^$1( |$)" "$known_file"
}

# Run one test line and leave its verdict beside its log
run_one() {
  local build=$1 timeout_s=$2 key=$3 harness=$4 test=$5
  shift 5
  local bin=$build/sim/$harness/V$harness
  local log=$build/logs/$key.log
  local ok=0 start=$SECONDS
  # Start every variable without a reset value at random, from the test's own seed
  local seed
  seed=$(grep -o '+SEED=[0-9]*' <<< "$*" | cut -d= -f2)
  if [[ -x $bin ]]; then
    timeout "$timeout_s" "$bin" +TEST="$test" "$@" \
      +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" \
      +verilator+coverage+file+"$build/cov/dat/$key.dat" > "$log" 2>&1
    local rc=$?
    if [[ $rc == 0 ]] && grep -qx "1 passed, 0 failed" "$log" && ! grep -q "%Error\|Assertion failed" "$log"; then
      ok=1
    fi
    [[ $rc == 124 ]] && echo "wall-clock time-out after ${timeout_s}s" >> "$log"
  else
    echo "missing simulation binary $bin" > "$log"
  fi
  echo "$ok $((SECONDS - start))" > "$build/logs/$key.verdict"
  echo "$((SECONDS - start)) $key" > "$build/logs/$key.time"
  echo "done  $key ($((SECONDS - start)) s)"
}
export -f run_one

# Collect the test lines
lines=()
for list in dv/tests/*_tests.txt; do
  [[ -f $list ]] || continue
  while read -r harness test args; do
    [[ -z ${harness:-} || $harness == \#* ]] && continue
    key=$test
    seed=$(grep -o '+SEED=[0-9]*' <<< "${args:-}" | cut -d= -f2)
    [[ -n $seed ]] && key=${test}_s$seed
    lines+=("$key $harness $test ${args:-}")
  done < "$list"
done
echo "running ${#lines[@]} simulation tests, $jobs at a time"

# Run them in parallel, the longest of the last run first
printf '%s\n' "${lines[@]}" \
  | awk 'FILENAME == ARGV[1] { time[$2] = $1; next } { print (($1 in time) ? time[$1] : 0), $0 }' \
    "$build/times.txt" - | sort -s -k1,1nr | cut -d' ' -f2- \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" ${@:5}' "$build" "$timeout_s"

# Register header test
if [[ -f sw/test/test_regs_header.c ]]; then
  ok=0
  if gcc -std=c99 -Wall -Wextra -Werror -Isw/include sw/test/test_regs_header.c \
      -o "$build/test_regs_header" > "$logs/regs_header.log" 2>&1 \
      && "$build/test_regs_header" >> "$logs/regs_header.log" 2>&1; then
    ok=1
  fi
  echo "$ok 0" > "$logs/regs_header.verdict"
  lines+=("regs_header gcc regs_header")
fi

# Report in list order
passed=0
failed=0
known=0
for line in "${lines[@]}"; do
  read -r key _ test _ <<< "$line"
  verdict=0
  [[ -f $logs/$key.verdict ]] && read -r verdict _ < "$logs/$key.verdict"
  if [[ $verdict == 1 ]]; then
    passed=$((passed + 1))
    if is_known "$key"; then
      echo "PASS  $key (listed as a known issue, now passes)"
    else
      echo "PASS  $key"
    fi
  elif is_known "$key"; then
    known=$((known + 1))
    echo "KNOWN $key (fails, listed in $known_file)"
  else
    failed=$((failed + 1))
    echo "FAIL  $key (log: $logs/$key.log)"
    tail -5 "$logs/$key.log" | sed 's/^/      /'
  fi
done

echo "known issues that fail: $known"
echo "$passed passed, $failed failed"
[[ $failed == 0 && $((passed + known)) -gt 0 ]]
