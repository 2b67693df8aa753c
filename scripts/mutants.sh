#!/usr/bin/env bash
# Run the mutant table: apply each fault to a copy and run its catching test
set -uo pipefail
cd "$(dirname "$0")/.."

work=${1:-build/mutants}
cores=${ALY_BUILD_JOBS:-$(nproc)}
table=dv/mutants/table.tsv
active=dv/mutants/active.txt
for file in "$table" "$active" dv/run_times.tsv; do
  [ -f "$file" ] || { echo "mutants: $file not found"; exit 1; }
done

# the rows of the table, without its comment and title lines
rows() {
  grep -v -e '^#' -e $'^id\t' "$table" || true
}

# --lines checks that every row's line and test are in place, and runs nothing
if [ "$work" = --lines ]; then
  failed=0
  for id in $(rows | cut -f1); do
    scripts/mutant_one.sh --check "$id" || failed=$((failed + 1))
  done
  echo "mutants: $failed rows to move or complete"
  [ "$failed" -eq 0 ]
  exit
fi

mkdir -p "$work"
rm -f "$work"/*.result
begin=$(date +%s)

# processor seconds of a job from the last measurement, so that the longest
# start first
expected() {
  awk -F'\t' -v name="$1" -v fallback="$2" \
    '$1 == name {found = $2} END {print (found == "" ? fallback : found)}' dv/run_times.tsv
}

# Every mutant starts from a copy of the testbench build that make test left
# in build/top or build/unit. A missing one is built first, without coverage.
ids=$(rows | while IFS=$'\t' read -r id unit _; do
  grep -qx "$unit" "$active" && echo "$id"
done)
needs() {
  local test kind first
  scripts/mutant_one.sh --check "$1" >/dev/null || return 0
  test=$(awk -F'\t' -v id="$1" '$1 == id {print $7}' "$table")
  read -r kind first _ <<< "$test"
  case $kind in
    top) echo "top_$first" ;;
    unit) dv/tb/run_unit_tests.sh --list | awk -v test="$first" '$2 == test {print "unit_" $1}' | uniq ;;
  esac
}
{
  for seed in $(for id in $ids; do needs "$id"; done | sort -u); do
    case $seed in
      top_*)
        [ ! -x "build/top/${seed#top_}/Valy_top" ] || continue
        command="ALY_COVERAGE=0 dv/tb/top/build.sh ${seed#top_}"
        ;;
      unit_*)
        [ ! -x "build/unit/${seed#unit_}/Vtb_${seed#unit_}" ] || continue
        command="ALY_COVERAGE=0 dv/tb/run_unit_tests.sh --build ${seed#unit_}"
        ;;
    esac
    echo "mutants: building the $seed testbench first" >&2
    printf 'seed.%s\t-\t100000\t1\t%s\n' "$seed" "$command"
  done
} > "$work/seeds.tsv"

# run the active rows, longest first, in one pool with the seed builds
{
  cat "$work/seeds.tsv"
  for id in $ids; do
    after=$(for seed in $(needs "$id"); do
      grep -q "^seed\.$seed	" "$work/seeds.tsv" && echo "seed.$seed"
    done | paste -sd, -)
    # a row never measured starts early if it runs on the large build or is a proof
    case $(awk -F'\t' -v id="$id" '$1 == id {print $7}' "$table") in
      "top large "*) default=600 ;;
      proof*) default=300 ;;
      *) default=100 ;;
    esac
    printf 'mutant.%s\t%s\t%s\t1\tscripts/mutant_one.sh %s %s\n' \
      "$id" "${after:--}" "$(expected "mutant.$id" "$default")" "$id" "$work"
  done
} > "$work/jobs.tsv"
echo "mutants: $(echo $ids | wc -w) mutants in $cores slots, longest first"
python3 scripts/pool.py "$cores" "$work/pool" < "$work/jobs.tsv"
cat "$work"/pool/mutant.*.out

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
gone=$(grep -l "^line gone" "$work"/*.result 2>/dev/null | xargs -r -n 1 basename | sed 's/\.result$//' | paste -sd ' ' -)
untested=$(grep -l "^no test" "$work"/*.result 2>/dev/null | xargs -r -n 1 basename | sed 's/\.result$//' | paste -sd ' ' -)
[ -z "$gone" ] || echo "mutants: line gone, to move to dv/mutants/left.tsv: $gone"
[ -z "$untested" ] || echo "mutants: no test named: $untested"
broken=$((broken + $(echo $gone $untested | wc -w)))
undecided=$(cat "$work"/*.result 2>/dev/null | grep -c "^undecided" || true)
missing=0
for id in $ids; do
  [ -f "$work/$id.result" ] || { echo "mutant $id: no result"; missing=$((missing + 1)); }
done
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, $known known survivors, $survived survived, $broken not built, not applied or without a test, $undecided not decided, $missing without a result"
echo "mutants: took $(($(date +%s) - begin)) s"
echo "$((killed + equivalent + waived)) passed, $((survived + broken + undecided + missing)) failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$undecided" -eq 0 ] && [ "$missing" -eq 0 ]
