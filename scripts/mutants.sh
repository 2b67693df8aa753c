#!/usr/bin/env bash
# Run the mutant table: apply each fault to a copy and run its catching test
set -uo pipefail
cd "$(dirname "$0")/.."

work=${1:-build/mutants}
cores=${ALY_BUILD_JOBS:-$(nproc)}
parallel=${MUTANT_JOBS:-$(((cores + 1) / 2))}
table=dv/mutants/table.tsv
active=dv/mutants/active.txt
mkdir -p "$work"
rm -f "$work"/*.result
begin=$(date +%s)

# Mutants never count coverage, so they run as fast as before it.
unset ALY_COVERAGE

# Every top-level mutant starts from the clean testbench of its build. The
# test suite leaves one in build/top, but with coverage counted, so a clean
# one is built in build/clean. It must sit as deep as build/top, because the
# generated makefiles name the sources by relative path.
seeds=build/clean
for build in $(tail -n +2 "$table" | cut -f7 | awk '$1 == "top" {print $2}' | sort -u); do
  rm -rf "${seeds:?}/$build"
  mkdir -p "$seeds"
  if [ -x "build/top/$build/Valy_top" ] && [ ! -f "build/top/$build/coverage.stamp" ]; then
    cp -a "build/top/$build" "$seeds/$build"
    rm -rf "$seeds/$build/logs" "$seeds/$build/coverage"
  else
    echo "mutants: building the clean $build testbench"
    ALY_OUT=$seeds/$build ALY_BUILD_JOBS=$cores dv/tb/top/build.sh "$build" \
      >"$work/clean_$build.log" 2>&1 ||
      echo "mutants: clean $build build failed, mutants build from scratch"
  fi
done
export ALY_MUTANT_SEED
ALY_MUTANT_SEED=$(cd "$seeds" && pwd)

# run the active rows, a few at a time
tail -n +2 "$table" | while IFS=$'\t' read -r id unit _; do
  grep -qx "$unit" "$active" && echo "$id"
done | xargs -P "$parallel" -I{} scripts/mutant_one.sh {} "$work"

killed=$(cat "$work"/*.result 2>/dev/null | grep -c "^killed" || true)
equivalent=$(cat "$work"/*.result 2>/dev/null | grep -c "^equivalent" || true)
survived=0
waived=0
known=0

# a survivor counts as waived only if listed with its reason
for result in "$work"/*.result; do
  [ -f "$result" ] || continue
  grep -q "^survived" "$result" || continue
  id=$(basename "$result" .result)
  if grep -q "^$id	" dv/mutants/waived.tsv 2>/dev/null; then
    echo "mutant $id: survived, waived: $(grep "^$id	" dv/mutants/waived.tsv | cut -f2)"
    waived=$((waived + 1))
  elif grep -qx "mutants $id" dv/known_failures.txt 2>/dev/null; then
    echo "mutant $id: survived, a known issue in doc/known_issues.rst"
    known=$((known + 1))
  else
    survived=$((survived + 1))
  fi
done
if [ "$waived" -gt 2 ]; then
  echo "mutants: more than two waivers"
  survived=$((survived + waived))
fi
broken=$(cat "$work"/*.result 2>/dev/null | grep -c "^broken" || true)
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $known known survivors, $survived survived, $broken not built or not applied"
echo "mutants: took $(($(date +%s) - begin)) s"
echo "$((killed + equivalent + waived)) passed, $((survived + broken)) failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
