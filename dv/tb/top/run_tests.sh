#!/bin/sh
# Run the top-level tests: run_tests.sh large|small [name pattern]
build=${1:-large}
pattern=${2:-.}
root=$(cd "$(dirname "$0")/../../.." && pwd)
binary=$root/build/top/$build/Valy_top
logs=$root/build/top/$build/logs
mkdir -p "$logs"
passed=0
failed=0

# run every listed seed of every test that applies to this build
while read -r target test seeds; do
  case $target in ''|\#*) continue ;; esac
  [ "$target" = both ] || [ "$target" = "$build" ] || continue
  echo "$test" | grep -q -- "$pattern" || continue
  for seed in $seeds; do
    log=$logs/${test}_$seed.log
    if [ -x "$binary" ]; then
      timeout 3600 "$binary" +test="$test" +seed="$seed" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
      status=$?
    else
      echo "testbench binary $binary not built" > "$log"
      status=1
    fi
    if [ $status -eq 0 ]; then
      passed=$((passed + 1))
      echo "PASS $build $test $seed"
    else
      failed=$((failed + 1))
      reason=$(sed -n 's/^FAIL [^:]*: //p' "$log" | head -n 1)
      echo "FAIL $build $test $seed: ${reason:-$(tail -n 1 "$log")}"
    fi
  done
done < "$root/dv/tb/top/tests.txt"

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
