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

cores=${ALY_BUILD_JOBS:-2}
pool=$out/pool

# check a finished suite's summary and check its FAIL lines against the known list
collect() {
  local name=$1
  local log=$out/$name.log
  grep -E "^(PASS|FAIL|building|running)" "$log"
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

# Count lines, branches and cover points in every testbench build, unless
# ALY_COVERAGE=0. The mutants start from these builds.
ALY_COVERAGE=${ALY_COVERAGE:-1}
export ALY_COVERAGE

# clear the results of the last run
rm -rf "$out/coverage" "$pool"
rm -f "$out"/*.log build/top/*/logs/*.result build/top/*/coverage/*.dat \
  build/unit/logs/*.result build/unit/coverage/*.dat

# Give each job its processor seconds from the last measurement, so that
# the longest start first. Builds get 100,000 s more, because every run
# waits for one. A job that was never measured gets the default of its
# suite, whose runs on the large build are the longest.
times=dv/run_times.tsv
[ -f "$times" ] || { echo "test: $times not found"; exit 1; }
expected() {
  awk -F'\t' -v name="$1" -v fallback="$2" -v extra="${3:-0}" \
    '$1 == name {found = $2} END {print (found == "" ? fallback : found) + extra}' "$times"
}

# list every build and run for scripts/pool.py
list_jobs() {
  local build test seed name unit default
  for build in large small; do
    default=3
    [ "$build" = small ] || default=30
    printf 'build.top_%s\t-\t%s\t1\tdv/tb/top/build.sh %s\n' \
      "$build" "$(expected "build.top_$build" 1000 100000)" "$build"
    dv/tb/top/run_tests.sh "$build" --list | while read -r test seed; do
      name=top_$build.$test.$seed
      printf '%s\tbuild.top_%s\t%s\t1\tdv/tb/top/run_tests.sh %s --run %s %s\n' \
        "$name" "$build" "$(expected "$name" "$default")" "$build" "$test" "$seed"
    done
  done
  dv/tb/run_unit_tests.sh --list | awk '{print $1}' | uniq | while read -r unit; do
    printf 'build.unit_%s\t-\t%s\t1\tdv/tb/run_unit_tests.sh --build %s\n' \
      "$unit" "$(expected "build.unit_$unit" 100 100000)" "$unit"
  done
  dv/tb/run_unit_tests.sh --list | while read -r unit test seed; do
    name=unit_$unit.$test.$seed
    printf '%s\tbuild.unit_%s\t%s\t1\tdv/tb/run_unit_tests.sh --run %s %s %s\n' \
      "$name" "$unit" "$(expected "$name" 10)" "$unit" "$test" "$seed"
  done
  printf 'model\t-\t%s\t1\tdv/tests/model/run.sh\n' "$(expected model 60)"

  # the loss measurement runs its batches in three processes of its own
  printf 'target3\t-\t%s\t3\tpython3 dv/tests/target3/run.py --processes %s\n' \
    "$(expected target3 300)" "$((cores < 3 ? cores : 3))"
}

mkdir -p "$pool"
list_jobs > "$pool/jobs.tsv"
echo "test: $(grep -c . "$pool/jobs.tsv") jobs in $cores slots, longest first"
python3 scripts/pool.py "$cores" "$pool" < "$pool/jobs.tsv"
echo "test: run times of every job in $pool/times.tsv"

# gather each suite's result lines and summary into its log
for build in large small; do
  dv/tb/top/run_tests.sh "$build" --summary >"$out/top_$build.log" 2>&1
done
dv/tb/run_unit_tests.sh --summary >"$out/unit.log" 2>&1
cp "$pool/model.out" "$out/model.log" 2>/dev/null
cp "$pool/target3.out" "$out/target3.log" 2>/dev/null

# count every build that failed and show the end of its output
for name in $(awk -F'\t' '$1 ~ /^build\./ && $4 != 0 {print $1}' "$pool/times.tsv"); do
  echo "test: $name failed, the end of $pool/$name.out follows"
  tail -n 20 "$pool/$name.out"
  failed=$((failed + 1))
done

for name in model unit target3 top_large top_small; do
  echo "test: suite $name"
  collect "$name"
done

# merge the coverage of each suite's passing runs for make coverage
if [ "$ALY_COVERAGE" = 1 ]; then
  mkdir -p "$out/coverage"
  for suite in top/large top/small unit; do
    files=(build/"$suite"/coverage/*.dat)
    [ -f "${files[0]}" ] || continue
    name=${suite//\//_}
    if verilator_coverage -write "$out/coverage/$name.dat" "${files[@]}" >/dev/null; then
      echo "$name ${#files[@]}" >>"$out/coverage/runs.txt"
      echo "test: coverage of ${#files[@]} $name runs merged"
    else
      echo "test: merging the coverage of $name failed"
      failed=$((failed + 1))
    fi
  done
fi

echo "test: $known_failed known failures, listed in doc/known_issues.rst"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
