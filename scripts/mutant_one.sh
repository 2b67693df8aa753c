#!/usr/bin/env bash
# Apply one mutant to a copy of the repository and run its catching test
set -uo pipefail
cd "$(dirname "$0")/.."

check_only=0
if [ "$1" = --check ]; then
  check_only=1
  shift
fi
id=$1
work=${2:-build/mutants}
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
IFS=$'\t' read -r _ unit kind file old new test <<< "$row"
copy=$work/$id
[ -n "$row" ] || { echo "mutant $id: not in dv/mutants/table.tsv"; exit 1; }

# A row whose line is gone from its file cannot be applied. It stays a
# failure until it is moved to dv/mutants/left.tsv and a new row is drawn.
hits=$(grep -cxF -- "$old" "$file" 2>/dev/null)
if [ "${hits:-0}" -eq 0 ]; then
  echo "mutant $id: LINE GONE from $file, move the row to dv/mutants/left.tsv"
  [ $check_only = 1 ] || echo "line gone" > "$work/$id.result"
  exit $check_only
fi
[ "$hits" -eq 1 ] || echo "mutant $id: its line stands $hits times in $file, the first is mutated"
case $test in
  "top large "* | "top small "* | "unit "* | "proof "*) ;;
  *)
    echo "mutant $id: NO TEST, the row names '$test'"
    [ $check_only = 1 ] || echo "no test" > "$work/$id.result"
    exit $check_only
    ;;
esac
if [ $check_only = 1 ]; then
  echo "mutant $id: line found in $file, test $test"
  exit 0
fi

# a row proved equivalent reruns its proof on the unmutated tree
if [[ $test == proof* ]]; then
  echo "mutant $id ($unit $kind): proving equivalence"
  if dv/mutants/proofs/prove.sh "$id" > "$work/$id.proof.log" 2>&1; then
    echo "mutant $id: proved equivalent"
    echo "equivalent" > "$work/$id.result"
  else
    echo "mutant $id: SURVIVED, proof failed (log $work/$id.proof.log)"
    echo "survived" > "$work/$id.result"
  fi
  exit 0
fi

rm -rf "$copy"
mkdir -p "$copy"
cp -a rtl dv sw scripts "$copy"/

# Start from the testbench builds that make test left, so make recompiles
# only the generated files that the fault changes. A copy builds with the
# coverage counters when its seed has them, so the unchanged files match.
read -r test_kind test_first _ <<< "$test"
coverage=0
if [ "$test_kind" = top ]; then
  seeds=$PWD/build/top
  benches=$test_first
else
  seeds=$PWD/build/unit
  benches=$(dv/tb/run_unit_tests.sh --list | awk -v test="$test_first" '$2 == test {print $1}' | uniq)
fi
for bench in $benches; do
  [ -d "$seeds/$bench" ] || continue
  mkdir -p "$copy/build/$test_kind"
  cp -a "$seeds/$bench" "$copy/build/$test_kind/$bench"
  rm -rf "$copy/build/$test_kind/$bench/logs" "$copy/build/$test_kind/$bench/coverage"
  [ ! -f "$seeds/$bench/coverage.stamp" ] || coverage=1
done
ALY_COVERAGE=$coverage
ALY_REUSE=$seeds
[ "$test_kind" = unit ] || ALY_REUSE=$seeds/$test_first
ALY_REUSE_ROOT=$PWD
export ALY_COVERAGE ALY_REUSE ALY_REUSE_ROOT

# apply the fault to the first line equal to the old text, in the copy only
if ! OLD="$old" NEW="$new" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
hits = [i for i, line in enumerate(lines) if line == os.environ["OLD"]]
if not hits:
    sys.exit(1)
lines[hits[0]] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
then
  echo "mutant $id: line not found in $file"
  echo "broken line" > "$work/$id.result"
  exit 0
fi

echo "mutant $id ($unit $kind): running $test"
begin=$(date +%s)
(cd "$copy" && scripts/run_one.sh "$test") > "$copy/run.log" 2>&1
case $? in
  0) verdict=survived text="SURVIVED" ;;
  1) verdict=killed text="killed by $(grep -m 1 -E "^FAIL" "$copy/run.log")" ;;
  2) verdict="broken build" text="does not build" ;;
  *) verdict=undecided text="not decided, $(tail -n 1 "$copy/run.log")" ;;
esac
echo "$verdict" > "$work/$id.result"
echo "mutant $id: $text ($(($(date +%s) - begin)) s)"

# drop the copied builds, about 200 MB each, and keep the logs
for bench in $benches; do
  rm -rf "${copy:?}/build/$test_kind/$bench"
done
