#!/usr/bin/env bash
# Apply one mutant to a copy of the repository and run its catching test
set -uo pipefail
cd "$(dirname "$0")/.."

id=$1
work=$2
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
IFS=$'\t' read -r _ unit kind file old new test <<< "$row"
copy=$work/$id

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

# Start a top-level mutant from the clean testbench build, so make
# recompiles only the generated files that the fault changes.
read -r test_kind test_build _ <<< "$test"
seed=${ALY_MUTANT_SEED:-build/top}/$test_build
if [ "$test_kind" = top ] && [ -x "$seed/Valy_top" ]; then
  mkdir -p "$copy/build/top"
  cp -a "$seed" "$copy/build/top/$test_build"
  rm -rf "$copy/build/top/$test_build/logs"
  ALY_REUSE=$(cd "$seed" && pwd)
  export ALY_REUSE
fi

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
if (cd "$copy" && ALY_BUILD_JOBS=2 scripts/run_one.sh "$test") > "$copy/run.log" 2>&1; then
  echo "mutant $id: SURVIVED"
  echo "survived" > "$work/$id.result"
elif grep -q "^BUILD FAILED" "$copy/run.log"; then
  echo "mutant $id: does not build"
  echo "broken build" > "$work/$id.result"
else
  echo "mutant $id: killed"
  echo "killed" > "$work/$id.result"
fi
echo "mutant $id: took $(($(date +%s) - begin)) s"
