#!/usr/bin/env bash
# Run every listed simulation test and the C header test
set -u
build=${1:-build}
timeout_s=${GQ_TEST_TIMEOUT:-600}
known_file=dv/tests/known_issues.txt
passed=0
failed=0
known=0
mkdir -p "$build/logs"

is_known() {
  [[ -f $known_file ]] && grep -qE "^$1( |$)" "$known_file"
}

report() {
  local name=$1 ok=$2
  if [[ $ok == 1 ]]; then
    passed=$((passed + 1))
    if is_known "$name"; then
      echo "PASS  $name (listed as a known issue, now passes)"
    else
      echo "PASS  $name"
    fi
  elif is_known "$name"; then
    known=$((known + 1))
    echo "KNOWN $name (fails, listed in $known_file)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (log: $build/logs/$name.log)"
  fi
}

# Simulation tests
for list in dv/tests/*_tests.txt; do
  [[ -f $list ]] || continue
  while read -r harness test args; do
    [[ -z ${harness:-} || $harness == \#* ]] && continue
    bin=$build/sim/$harness/V$harness
    log=$build/logs/$test.log
    echo "run   $test ($harness $args)"
    ok=0
    if [[ -x $bin ]]; then
      # shellcheck disable=SC2086
      timeout "$timeout_s" "$bin" +TEST="$test" $args > "$log" 2>&1
      rc=$?
      if [[ $rc == 0 ]] && grep -qx "1 passed, 0 failed" "$log" && ! grep -q "%Error\|Assertion failed" "$log"; then
        ok=1
      fi
    else
      echo "missing simulation binary $bin" > "$log"
    fi
    report "$test" "$ok"
  done < "$list"
done

# Register header test
if [[ -f sw/test/test_regs_header.c ]]; then
  echo "run   regs_header (gcc)"
  ok=0
  if gcc -std=c99 -Wall -Wextra -Werror -Isw/include sw/test/test_regs_header.c \
      -o "$build/test_regs_header" > "$build/logs/regs_header.log" 2>&1 \
      && "$build/test_regs_header" >> "$build/logs/regs_header.log" 2>&1; then
    ok=1
  fi
  report regs_header "$ok"
fi

echo "known issues that fail: $known"
echo "$passed passed, $failed failed"
[[ $failed == 0 && $((passed + known)) -gt 0 ]]
