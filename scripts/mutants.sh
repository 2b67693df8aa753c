#!/usr/bin/env bash
# Run the mutant table: apply each fault to a copy and run its catching test
set -uo pipefail
cd "$(dirname "$0")/.."

work=${1:-build/mutants}
table=dv/mutants/table.tsv
active=dv/mutants/active.txt
mkdir -p "$work"
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id unit kind file old new test; do
  [ "$id" = id ] && continue
  grep -qx "$unit" "$active" || continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv sw scripts "$copy"/

  # apply the one-line fault to the copy only
  if ! OLD="$old" NEW="$new" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
text = open(path).read().split("\n")
hits = [i for i, line in enumerate(text) if line == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit(1)
text[hits[0]] = os.environ["NEW"]
open(path, "w").write("\n".join(text))
PY
  then
    echo "mutant $id: line not found once in $file"
    broken=$((broken + 1))
    continue
  fi

  echo "mutant $id ($unit $kind): running $test"
  if (cd "$copy" && scripts/run_one.sh "$test") > "$copy/run.log" 2>&1; then
    echo "mutant $id: SURVIVED"
    survived=$((survived + 1))
  else
    status=$(tail -n 1 "$copy/run.log")
    if grep -q "^BUILD FAILED" "$copy/run.log"; then
      echo "mutant $id: does not build"
      broken=$((broken + 1))
    else
      echo "mutant $id: killed ($status)"
      killed=$((killed + 1))
    fi
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken not built"
echo "$killed passed, $((survived + broken)) failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
