#!/usr/bin/env bash
# Build and run one mutant's test: run_one.sh "top BUILD TEST SEED" or "unit TEST SEED"
set -uo pipefail
cd "$(dirname "$0")/.."

# Exit 0 when the test passes and 1 when a check of the testbench fails,
# its cycle watchdog included. A build failure exits 2, and a run that ends
# without a verdict of its own, by the time-out or a crash, exits 3.
read -r kind first second third <<< "$1"
case $kind in
  top)
    mkdir -p build
    if ! dv/tb/top/build.sh "$first" > build/run_one_build.log 2>&1; then
      tail -n 20 build/run_one_build.log
      echo "BUILD FAILED"
      exit 2
    fi
    timeout 1200 "build/top/$first/Valy_top" +test="$second" +seed="$third" \
      +verilator+rand+reset+2 +verilator+seed+"$third" > build/run_one_test.log 2>&1
    status=$?
    cat build/run_one_test.log
    if [ $status -eq 0 ]; then
      exit 0
    elif [ $status -eq 124 ]; then
      echo "TIMEOUT after 1200 s"
      exit 3
    elif grep -q "^FAIL $second seed $third: " build/run_one_test.log; then
      exit 1
    fi
    echo "NO VERDICT: the testbench exited with $status and printed no FAIL line"
    exit 3
    ;;
  unit)
    # Run the test on every bench that lists it, the large build's first.
    # It is caught only if it fails on all of them.
    benches=$(dv/tb/run_unit_tests.sh --list | awk -v test="$first" '$2 == test {print $1}' | uniq)
    if [ -z "$benches" ]; then
      echo "no unit bench lists $first"
      exit 2
    fi
    for bench in $benches; do
      if ! dv/tb/run_unit_tests.sh --build "$bench"; then
        echo "BUILD FAILED"
        exit 2
      fi
      dv/tb/run_unit_tests.sh --run "$bench" "$first" "$second"
      run=${first}_$second
      [ "$bench" = "${bench%_small}" ] || run=small_$run
      log=build/unit/logs/$run.log
      if grep -q "^PASS" "build/unit/logs/$run.result"; then
        exit 0
      elif grep -q "^TIMEOUT" "$log"; then
        exit 3
      elif ! grep -q "^FAIL" "$log"; then
        echo "NO VERDICT: $bench printed no FAIL line"
        exit 3
      fi
    done
    exit 1
    ;;
  *)
    echo "unknown test kind $kind"
    exit 2
    ;;
esac
