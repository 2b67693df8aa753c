#!/usr/bin/env bash
# Prove a surviving mutant equivalent: prove.sh ID
set -uo pipefail
cd "$(dirname "$0")/../../.."
root=$PWD

id=$1
config=dv/mutants/proofs/$(echo "$id" | tr 'A-Z' 'a-z').conf
work=$root/build/proofs/$id
if [ ! -f "$config" ]; then
  echo "FAIL mutant $id: no proof configuration $config"
  echo "0 passed, 1 failed"
  exit 1
fi
top=""
sources=""
unmatched=""
method=eqy
scope=""
compare=""
keep=""
cut=""
aux=""
reader=""
lemma=""
assume=""
. "$config"
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
IFS=$'\t' read -r _ unit kind file old new test <<< "$row"
rm -rf "$work"
mkdir -p "$work/mutant"
fail() {
  echo "FAIL mutant $id: $1"
  echo "0 passed, 1 failed"
  exit 1
}

# apply the fault to a copy of its file, once as the module and once renamed
if ! OLD="$old" NEW="$new" python3 - "$file" "$work/mutant/$(basename "$file")" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
hits = [i for i, line in enumerate(lines) if line == os.environ["OLD"]]
if not hits:
    sys.exit(1)
lines[hits[0]] = os.environ["NEW"]
open(sys.argv[2], "w").write("\n".join(lines))
PY
then
  fail "line not found in $file"
fi
mutant=$work/mutant/$(basename "$file")
sed "s/^module $top\b/module ${top}_gate/" "$mutant" > "$work/mutant/gate.sv"
list=""
for source in $sources; do list="$list $root/$source"; done
sources=$list

# A mutant that leaves the elaborated netlist as it was, such as one in a
# function that fills a constant table, is proved by comparing the two
# netlists. eqy would spend a proof on each of thousands of partitions.
if [ "$method" = netlist ]; then
  echo "mutant $id: netlists of $top with and without the fault"
  for side in gold gate; do
    if [ $side = gold ]; then source=$root/$file; else source=$mutant; fi
    (cd "$work" && yosys -q -l "$side.log" -p "read_slang $sources $source --top $top;
      prep -top $top; write_verilog -noattr $side.v") > /dev/null 2>&1 \
      || fail "Yosys could not elaborate the $side netlist, see $work/$side.log"
  done
  cmp -s "$work/gold.v" "$work/gate.v" || fail "the netlists differ"
  echo "PASS mutant $id: proved equivalent (identical netlists)"
  echo "1 passed, 0 failed"
  exit 0
fi

# A mutant that differs from reset at its own module is proved at the scope
# of a parent, under the parent's input assumptions, from reset. The same
# miter from any state must fail, or the proof is not shown to need reset.
if [ -n "$scope" ]; then
  SOURCES="$sources" GOLD_FILE="$root/$file" MUTANT="$mutant" SCOPE="$scope" \
    COMPARE="$compare" KEEP="$keep" CUT="$cut" AUX="$aux" READER="$reader" ASSUME="$assume" python3 - > "$work/scope.json" <<'PY'
import json, os
gold = os.environ["SOURCES"].split()
gate = [os.environ["MUTANT"] if s == os.environ["GOLD_FILE"] else s for s in gold]
print(json.dumps({
    "scope": os.environ["SCOPE"], "gold": gold, "gate": gate,
    "compare": os.environ["COMPARE"].split(), "keep": os.environ["KEEP"].split(),
    "cut": os.environ["CUT"].split(),
    "reader": os.environ["READER"].split(),
    "aux": [line for line in os.environ["AUX"].split("\n") if line.strip()],
    "assume": [line for line in os.environ["ASSUME"].split("\n") if line.strip()],
}, indent=1))
PY
  echo "mutant $id: miter of $scope on $compare from reset"
  TMPDIR=/tmp timeout "${ALY_PROOF_TIMEOUT:-3600}" \
    python3 dv/mutants/proofs/scope_miter.py "$work/scope" "$work/scope.json" \
    || fail "$compare of $scope not proved equal from reset, see $work/scope"
  TMPDIR=/tmp timeout "${ALY_PROOF_TIMEOUT:-3600}" \
    python3 dv/mutants/proofs/scope_miter.py --any-state "$work/control" "$work/scope.json"
  if [ $? -ne 1 ]; then
    fail "control miter from any state did not fail, so the reset proof is not shown to matter"
  fi
  echo "mutant $id: control miter from any state fails as expected"

  # An assumption of the miter may be proved on its own, on the unit that
  # drives the cut wires.
  if [ -n "$lemma" ]; then
    sby -f -d "$work/lemma" "$lemma" > "$work/lemma.log" 2>&1
    status=$(cat "$work/lemma/status" 2>/dev/null | cut -d' ' -f1)
    [ "$status" = PASS ] || fail "assumption not proved by $lemma, see $work/lemma.log"
    echo "mutant $id: assumption proved by $lemma"
  fi
  echo "PASS mutant $id: proved equivalent ($compare of $scope from reset)"
  echo "1 passed, 0 failed"
  exit 0
fi

# eqy proves every partition that matches from any state. Yosys sat
# induction settles most partitions in about a second, far faster than an
# SBY run each, so SBY only gets the partitions that it leaves open.
echo "mutant $id: eqy on $file, $unmatched left unmatched"
{
  echo "[gold]"
  echo "read_slang $sources $root/$file --top $top"
  echo "prep -top $top"
  echo "memory_map"
  echo "opt_clean"
  echo
  echo "[gate]"
  echo "read_slang $sources $mutant --top $top"
  echo "prep -top $top"
  echo "memory_map"
  echo "opt_clean"
  echo
  echo "[match *]"
  for signal in $unmatched; do
    echo "gold-nomatch $signal"
    echo "gate-nomatch $signal"
  done
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 20"
  echo "engine smtbmc bitwuzla"
} > "$work/$id.eqy"
(cd "$work" && TMPDIR=/tmp timeout "${ALY_PROOF_TIMEOUT:-3600}" eqy -f -j 1 "$id.eqy") > "$work/eqy.log" 2>&1
if grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "PASS mutant $id: proved equivalent by eqy"
  echo "1 passed, 0 failed"
  exit 0
fi
grep -q "Failed to prove equivalence for" "$work/eqy.log" || fail "eqy did not finish, see $work/eqy.log"
failed=$(sed -n "s/.*Failed to prove equivalence of partition $top\.//p" "$work/eqy.log" | tr '\n' ' ')
grep "Warning: Failed to prove" "$work/eqy.log" | sed 's/^.*Warning: /mutant '"$id"': eqy: /'
echo "mutant $id: partitions left to prove from reset: $failed"

# The partitions eqy left are proved from reset. The same miter started
# from any state must fail, or the reset start is not what the proof uses.
python3 dv/mutants/proofs/reset_miter.py "$work/reset" "$top" "$root/$file" \
  "$sources $work/mutant/gate.sv" $failed || fail "partitions $failed not equal from reset"
python3 dv/mutants/proofs/reset_miter.py --any-state "$work/control" "$top" "$root/$file" \
  "$sources $work/mutant/gate.sv" $failed
if [ $? -ne 1 ]; then
  fail "control miter from any state did not fail, so the reset proof is not shown to matter"
fi
echo "mutant $id: control miter from any state fails as expected"
echo "PASS mutant $id: proved equivalent (eqy partitions, then $failed from reset)"
echo "1 passed, 0 failed"
