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
suites="top_large top_small unit"
files=()
for suite in $suites; do
  runs=$(awk -v suite="$suite" '$1 == suite {print $2}' "$data/runs.txt")
  if [ -z "$runs" ]; then
    echo "coverage: FAIL: no passing $suite run left coverage"
    exit 1
  fi
  if [ ! -s "$data/$suite.dat" ]; then
    echo "coverage: FAIL: $data/$suite.dat is missing or empty"
    exit 1
  fi
  echo "coverage: $runs passing $suite runs"
  files+=("$data/$suite.dat")
done

# merge the suites and annotate the sources
mkdir -p "$out"
rm -rf "$out/annotated" "$out/merged.dat"
if ! verilator_coverage -write "$out/merged.dat" "${files[@]}" >/dev/null; then
  echo "coverage: FAIL: verilator_coverage could not merge ${files[*]}"
  exit 1
fi
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null ||
  echo "coverage: annotation failed, the figures below are still valid"
echo "coverage: annotated sources in $out/annotated"

# each build's top-level runs alone, for information
for build in large small; do
  python3 dv/coverage/report.py --totals "top-level tests of the $build build" "$data/top_$build.dat" ||
    exit 1
done

python3 dv/coverage/report.py --missed "$out/missed.txt" "$out/merged.dat"
