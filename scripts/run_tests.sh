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

# run one suite, then take its summary and check its FAIL lines against the known list
suite() {
  local name=$1
  shift
  local log=$out/$name.log
  echo "test: suite $name"
  "$@" 2>&1 | tee "$log" | grep -E "^(PASS|FAIL|building|running)" || true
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

suite model dv/tests/model/run.sh
suite unit dv/tb/run_unit_tests.sh
suite target3 python3 dv/tests/target3/run.py
suite top_large bash -c "dv/tb/top/build.sh large && dv/tb/top/run_tests.sh large" 
suite top_small bash -c "dv/tb/top/build.sh small && dv/tb/top/run_tests.sh small"

echo "test: $known_failed known failures, listed in doc/known_issues.rst"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
