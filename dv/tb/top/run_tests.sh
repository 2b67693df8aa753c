#!/bin/sh
# Run the top-level tests: run_tests.sh large|small [name pattern]
build=${1:-large}
pattern=${2:-.}
root=$(cd "$(dirname "$0")/../../.." && pwd)
binary=$root/build/top/$build/Valy_top
logs=$root/build/top/$build/logs
coverage=$root/build/top/$build/coverage
jobs=${ALY_TEST_JOBS:-1}
mkdir -p "$logs"

# run one test on one seed and leave its result line next to its log
if [ "$pattern" = --run ]; then
  test=$3
  seed=$4
  log=$logs/${test}_$seed.log
  # an instrumented binary writes the coverage of a passing run
  data=""
  if [ -f "$root/build/top/$build/coverage.stamp" ]; then
    mkdir -p "$coverage"
    data="+coverage=$coverage/${test}_$seed.dat"
  fi
  if [ -x "$binary" ]; then
    timeout 3600 "$binary" +test="$test" +seed="$seed" $data \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
    status=$?
    [ $status -ne 124 ] || echo "TIMEOUT after 3600 s" >> "$log"
  else
    echo "testbench binary $binary not built" > "$log"
    status=1
  fi
  if [ $status -eq 0 ]; then
    line="PASS $build $test $seed"
  else
    reason=$(sed -n 's/^FAIL [^:]*: //p' "$log" | head -n 1)
    line="FAIL $build $test $seed: ${reason:-$(tail -n 1 "$log")}"
  fi
  echo "$line" > "$logs/${test}_$seed.result"
  echo "$line"
  exit 0
fi

# every listed seed of every test that applies to this build
list() {
  while read -r target test seeds; do
    case $target in ''|\#*) continue ;; esac
    [ "$target" = both ] || [ "$target" = "$build" ] || continue
    echo "$test" | grep -q -- "$pattern" || continue
    for seed in $seeds; do
      echo "$test $seed"
    done
  done < "$root/dv/tb/top/tests.txt"
}

# --list prints every run, for scripts/run_tests.sh
if [ "$pattern" = --list ]; then
  pattern=.
  list
  exit 0
fi

# --summary counts the results that --run left, without running anything
summary=0
if [ "$pattern" = --summary ]; then
  pattern=.
  summary=1
else
  # run up to ALY_TEST_JOBS tests at once
  rm -f "$logs"/*.result "$coverage"/*.dat
  list | xargs -P "$jobs" -L 1 "$0" "$build" --run
fi

# one result per listed run
passed=0
failed=0
for run in $(list | tr ' ' '_'); do
  result=$logs/$run.result
  [ $summary = 0 ] || cat "$result" 2>/dev/null
  if grep -q "^PASS" "$result" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [ -f "$result" ] || echo "FAIL $build $(echo "$run" | sed -E 's/_([0-9]+)$/ \1/'): no result"
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
