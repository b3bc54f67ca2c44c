#!/usr/bin/env bash
# Run the listed simulation tests and the C header test
set -u
build=${1:-build}
mode=${2:-all}
jobs=${GQ_TEST_JOBS:-$(nproc)}
timeout_s=${GQ_TEST_TIMEOUT:-1800}
known_file=dv/tests/known_issues.txt
only_harness=${GQ_TEST_HARNESS:-}
times_file=dv/tests/test_times.txt
logs=$build/logs
data=$build/cov/dat

is_known() {
  [[ -f $known_file ]] && grep -qE "^$1( |$)" "$known_file"
}

# Collect the test lines as "key harness test args", of one harness when GQ_TEST_HARNESS names it
lines=()
for list in dv/tests/*_tests.txt; do
  [[ -f $list ]] || continue
  while read -r harness test args; do
    [[ -z ${harness:-} || $harness == \#* ]] && continue
    [[ -n $only_harness && $harness != "$only_harness" ]] && continue
    key=$test
    [[ ${args:-} =~ \+SEED=([0-9]+) ]] && key=${test}_s${BASH_REMATCH[1]}
    lines+=("$key $harness $test ${args:-}")
  done < "$list"
done

# Sort the lines by expected run time, longest first. The table gives the times, the last
# run on this build overrides it, and a test that neither knows starts first
ordered() {
  local sources=() file
  for file in "$times_file" "$build/times.txt" "$logs"/*.time; do
    [[ -f $file ]] && sources+=("$file")
  done
  printf '%s\n' "${lines[@]}" \
    | awk 'FILENAME != "-" { if ($1 ~ /^[0-9]+$/) time[$2] = $1; next }
           { print (($1 in time) ? time[$1] : 1000000000), $0 }' "${sources[@]}" - \
    | sort -s -k1,1nr | cut -d' ' -f2-
}

# Keep the times of the last run for the order, then clear its results
start() {
  mkdir -p "$logs" "$data"
  if compgen -G "$logs/*.time" > /dev/null; then
    cat "$logs"/*.time > "$build/times.txt"
  fi
  rm -f "$logs"/*.verdict "$logs"/*.time "$logs"/*.cpu "$data"/*.dat
  cp "$build/sim/config.txt" "$logs/config.txt" 2> /dev/null || echo "no build options" > "$logs/config.txt"
}

# Run one test line and leave its verdict, wall time and processor time beside its log
run_one() {
  local build=$1 timeout_s=$2 key=$3 harness=$4 test=$5
  shift 5
  local bin=$build/sim/$harness/V$harness
  local log=$build/logs/$key.log
  local ok=0 start=$SECONDS
  # Start every variable without a reset value at random, from the test's own seed
  local seed=1
  [[ $* =~ \+SEED=([0-9]+) ]] && seed=${BASH_REMATCH[1]}
  if [[ -x $bin ]]; then
    local TIMEFORMAT='%R %U %S'
    { time timeout "$timeout_s" "$bin" +TEST="$test" "$@" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" \
        +verilator+coverage+file+"$build/cov/dat/$key.dat" > "$log" 2>&1; } 2> "$build/logs/$key.cpu"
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

# Run the register header test, then report in list order
report() {
  if [[ -f sw/test/test_regs_header.c && -z $only_harness ]]; then
    local ok=0
    if gcc -std=c99 -Wall -Wextra -Werror -Isw/include sw/test/test_regs_header.c \
        -o "$build/test_regs_header" > "$logs/regs_header.log" 2>&1 \
        && "$build/test_regs_header" >> "$logs/regs_header.log" 2>&1; then
      ok=1
    fi
    echo "$ok 0" > "$logs/regs_header.verdict"
    lines+=("regs_header gcc regs_header")
  fi

  local passed=0 failed=0 known=0 line key test verdict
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
      tail -5 "$logs/$key.log" 2> /dev/null | sed 's/^/      /'
    fi
  done

  cat "$logs"/*.cpu 2> /dev/null | awk '{ cpu += $2 + $3 } END { printf "simulation processor time: %d s\n", cpu }'
  echo "known issues that fail: $known"
  echo "$passed passed, $failed failed"
  [[ $failed == 0 && $((passed + known)) -gt 0 ]]
}

case $mode in
  # Print key:harness in run order for make
  order)
    ordered | awk '{ print $1 ":" $2 }'
    ;;
  start)
    start
    ;;
  # Run the test of one key
  one)
    key=${3:?run_tests.sh: one needs a test key}
    for line in "${lines[@]}"; do
      if [[ ${line%% *} == "$key" ]]; then
        # shellcheck disable=SC2086
        run_one "$build" "$timeout_s" $line
        exit 0
      fi
    done
    echo "run_tests.sh: no test $key in dv/tests/*_tests.txt" >&2
    exit 1
    ;;
  report)
    report
    ;;
  # Run every test here, then report
  all)
    start
    echo "running ${#lines[@]} simulation tests, $jobs at a time"
    ordered | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" ${@:5}' "$build" "$timeout_s"
    report
    ;;
  *)
    echo "run_tests.sh: unknown mode $mode" >&2
    exit 1
    ;;
esac
