#!/usr/bin/env bash
# Run every self-checking suite and add up the results
set -uo pipefail
cd "$(dirname "$0")/.."

out=${1:-build/test}
mkdir -p "$out"
known=dv/known_failures.txt
passed=0
failed=0
known_failed=0

# Suites run side by side. The two top-level testbench builds dominate, so
# each build and each set of top-level runs gets half of the cores.
cores=${ALY_BUILD_JOBS:-2}
half=$(((cores + 1) / 2))

# start one suite in the background; its log gets its output and run time
start_suite() {
  local name=$1
  shift
  echo "test: suite $name started"
  (
    begin=$(date +%s)
    "$@" >"$out/$name.log" 2>&1
    echo "suite $name exit $? after $(($(date +%s) - begin)) s" >"$out/$name.time"
  ) &
}

# take a finished suite's summary and check its FAIL lines against the known list
collect() {
  local name=$1
  local log=$out/$name.log
  grep -E "^(PASS|FAIL|building|running)" "$log"
  echo "test: $(cat "$out/$name.time" 2>/dev/null || echo "suite $name left no time")"
  local summary
  summary=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "test: suite $name ended without a summary line"
    failed=$((failed + 1))
    return
  fi
  local summary_pass summary_fail listed
  summary_pass=$(echo "$summary" | cut -d' ' -f1)
  summary_fail=$(echo "$summary" | cut -d' ' -f3)
  passed=$((passed + summary_pass))
  while IFS= read -r line; do
    key=$(echo "$line" | sed -E 's/^FAIL ([^:]*).*/\1/')
    if grep -qxF "$name $key" "$known" 2>/dev/null; then
      echo "test: known failure: $name $key"
      known_failed=$((known_failed + 1))
    else
      failed=$((failed + 1))
    fi
  done < <(grep -E "^FAIL" "$log")

  # failures the suite counted without a FAIL line of their own
  listed=$(grep -cE "^FAIL" "$log" || true)
  if [ "$summary_fail" -gt "$listed" ]; then
    failed=$((failed + summary_fail - listed))
  fi
}

# Count lines, branches and cover points in every testbench build, unless
# ALY_COVERAGE=0. The mutants build their own testbenches without it.
ALY_COVERAGE=${ALY_COVERAGE:-1}
export ALY_COVERAGE
rm -rf "$out/coverage"

rm -f "$out"/*.time
start_suite top_large env ALY_BUILD_JOBS=$half ALY_TEST_JOBS=$half \
  bash -c "dv/tb/top/build.sh large && dv/tb/top/run_tests.sh large"
start_suite top_small env ALY_BUILD_JOBS=$half ALY_TEST_JOBS=$half \
  bash -c "dv/tb/top/build.sh small && dv/tb/top/run_tests.sh small"
start_suite unit env ALY_BUILD_JOBS=$half dv/tb/run_unit_tests.sh
start_suite model dv/tests/model/run.sh
start_suite target3 python3 dv/tests/target3/run.py
wait

for name in model unit target3 top_large top_small; do
  echo "test: suite $name"
  collect "$name"
done

# merge the coverage of each suite's passing runs for make coverage
if [ "$ALY_COVERAGE" = 1 ]; then
  mkdir -p "$out/coverage"
  for suite in top/large top/small unit; do
    files=(build/"$suite"/coverage/*.dat)
    [ -f "${files[0]}" ] || continue
    name=${suite//\//_}
    if verilator_coverage -write "$out/coverage/$name.dat" "${files[@]}" >/dev/null; then
      echo "$name ${#files[@]}" >>"$out/coverage/runs.txt"
      echo "test: coverage of ${#files[@]} $name runs merged"
    else
      echo "test: merging the coverage of $name failed"
      failed=$((failed + 1))
    fi
  done
fi

echo "test: $known_failed known failures, listed in doc/known_issues.rst"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
