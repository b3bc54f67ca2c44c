#!/usr/bin/env bash
# Coverage of the RTL over the tests of make test
set -u
build=${1:-build}
logs=$build/logs
data=$build/cov/dat
start=$(date +%s)

# Run the tests here unless make test ran every one of them on this instrumented build
fresh=1
grep -q -- --coverage-line "$build/sim/config.txt" 2> /dev/null || fresh=0
cmp -s "$build/sim/config.txt" "$logs/config.txt" || fresh=0
for list in dv/tests/*_tests.txt; do
  while read -r harness test args; do
    [[ -z ${harness:-} || $harness == \#* ]] && continue
    key=$test
    [[ ${args:-} =~ \+SEED=([0-9]+) ]] && key=${test}_s${BASH_REMATCH[1]}
    stamp=$build/sim/$harness.stamp
    [[ -x $build/sim/$harness/V$harness && -f $logs/$key.verdict && ! $stamp -nt $logs/$key.verdict ]] || fresh=0
  done < "$list"
done
if [[ $fresh == 0 ]]; then
  echo "coverage: no run of make test on this instrumented build, running the tests"
  bash dv/scripts/run_tests.sh "$build" > "$build/cov_tests.txt" 2>&1
  tail -1 "$build/cov_tests.txt"
fi

# Take the data file of every listed test that passed
data_files=()
passed=0
failed=0
missing=0
for list in dv/tests/*_tests.txt; do
  while read -r harness test args; do
    [[ -z ${harness:-} || $harness == \#* ]] && continue
    key=$test
    seed=$(grep -o '+SEED=[0-9]*' <<< "${args:-}" | cut -d= -f2)
    [[ -n $seed ]] && key=${test}_s$seed
    verdict=0
    [[ -f $logs/$key.verdict ]] && read -r verdict _ < "$logs/$key.verdict"
    if [[ $verdict != 1 ]]; then
      failed=$((failed + 1))
      echo "coverage: $key did not pass, so its data does not count"
    elif [[ -s $data/$key.dat ]]; then
      passed=$((passed + 1))
      data_files+=("$data/$key.dat")
    else
      missing=$((missing + 1))
      echo "coverage: $key passed but left no data file $data/$key.dat"
    fi
  done < "$list"
done
echo "coverage: $passed tests passed with data, $failed did not pass, $missing passed without data"
if [[ $missing != 0 || $passed == 0 ]]; then
  echo "coverage: no data to merge, or a passing test without its data file"
  exit 1
fi

# Merge and report
verilator_coverage --write "$build/cov/merged.dat" "${data_files[@]}" || exit 1
echo "coverage: merged ${#data_files[@]} data files into $build/cov/merged.dat"
python3 dv/scripts/coverage.py --data "$build/cov/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --cover dv/tb/gq_cover.sv --report "$build/cov/uncovered.txt"
status=$?
echo "coverage: wall time $(($(date +%s) - start)) s"
exit $status
