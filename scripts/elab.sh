#!/usr/bin/env bash
# Yosys elaboration check of one build
set -euo pipefail

file_list=$1
top=$2
log=$3

# Elaborate without checkers. The only latches allowed are the behavioural
# models inside the clock-gate wrapper, which map to library gates.
echo "elab: reading $file_list with top $top"
if ! yosys -l "$log" -q -p "
    read_slang -f $file_list --top $top;
    hierarchy -top $top;
    proc;
    check -assert;
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u a:src=*aly_clock_gate.sv* %d;
    " >/dev/null; then
  echo "elab: FAILED for $top, see $log"
  grep -E "ERROR|Warning|problem" "$log" | head -40
  exit 1
fi
grep -E "Found and reported" "$log" || {
  echo "elab: no check report in $log"
  exit 1
}
echo "elab: $top passed"
