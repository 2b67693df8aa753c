#!/usr/bin/env bash
# Build and run one test: run_one.sh "top BUILD TEST SEED" or "unit TEST SEED"
set -uo pipefail
cd "$(dirname "$0")/.."

read -r kind first second third <<< "$1"
case $kind in
  top)
    if ! dv/tb/top/build.sh "$first" > build_top.log 2>&1; then
      echo "BUILD FAILED"
      exit 1
    fi
    exec timeout 1200 "build/top/$first/Valy_top" +test="$second" +seed="$third" \
      +verilator+rand+reset+2 +verilator+seed+"$third"
    ;;
  unit)
    output=$(dv/tb/run_unit_tests.sh "$first" 2>&1)
    echo "$output"
    if echo "$output" | grep -q "^build of .* failed"; then
      echo "BUILD FAILED"
      exit 1
    fi
    echo "$output" | grep -q "^PASS $first $second$"
    ;;
  *)
    echo "unknown test kind $kind"
    exit 2
    ;;
esac
