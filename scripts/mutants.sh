#!/usr/bin/env bash
# Run the mutant table: apply each fault to a copy and run its catching test
set -uo pipefail
cd "$(dirname "$0")/.."

work=${1:-build/mutants}
parallel=${MUTANT_JOBS:-3}
table=dv/mutants/table.tsv
active=dv/mutants/active.txt
mkdir -p "$work"
rm -f "$work"/*.result

# run the active rows, a few at a time
tail -n +2 "$table" | while IFS=$'\t' read -r id unit _; do
  grep -qx "$unit" "$active" && echo "$id"
done | xargs -P "$parallel" -I{} scripts/mutant_one.sh {} "$work"

killed=$(cat "$work"/*.result 2>/dev/null | grep -c "^killed" || true)
survived=$(cat "$work"/*.result 2>/dev/null | grep -c "^survived" || true)
broken=$(cat "$work"/*.result 2>/dev/null | grep -c "^broken" || true)
echo "mutants: $killed killed, $survived survived, $broken not built or not applied"
echo "$killed passed, $((survived + broken)) failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
