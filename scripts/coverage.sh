#!/usr/bin/env bash
# Report the RTL coverage of make test
set -uo pipefail
cd "$(dirname "$0")/.."

test_out=${1:-build/test}
out=${2:-build/coverage}
data=$test_out/coverage

# run the tests first if they left no coverage
if [ ! -f "$data/runs.txt" ]; then
  echo "coverage: no coverage from make test in $data, running it"
  ALY_COVERAGE=1 scripts/run_tests.sh "$test_out" ||
    echo "coverage: make test failed, reporting the runs that passed"
fi
if [ ! -f "$data/runs.txt" ]; then
  echo "coverage: FAIL: make test left no coverage in $data"
  exit 1
fi
for suite in top_large top_small unit; do
  runs=$(awk -v suite="$suite" '$1 == suite {print $2}' "$data/runs.txt")
  if [ -z "$runs" ]; then
    echo "coverage: FAIL: no passing $suite run left coverage"
    exit 1
  fi
  echo "coverage: $runs passing $suite runs"
done

# merge the suites and annotate the sources
mkdir -p "$out"
rm -rf "$out/annotated"
verilator_coverage -write "$out/merged.dat" "$data"/*.dat >/dev/null || exit 1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null ||
  echo "coverage: annotation failed, the figures below are still valid"
echo "coverage: annotated sources in $out/annotated"

python3 dv/coverage/report.py --missed "$out/missed.txt" "$out/merged.dat"
