#!/usr/bin/env bash
# Generic-gate area account
set -uo pipefail

build=${1:-large}
work=${2:-build_area/$build}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)
tops=("$@")
[ ${#tops[@]} -gt 0 ] || tops=(aly_kb aly_mmse aly_qr)

case $build in
  large | small) ;;
  *)
    echo "area: unknown build $build"
    exit 2
    ;;
esac
: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=${TMPDIR:-/tmp}
mkdir -p "$work"
work=$(cd "$work" && pwd)
failed=0

for top in "${tops[@]}"; do
  out=$work/$top
  mkdir -p "$out"
  start=$(date +%s)

  # Take sources, parameters and the flop and macro libraries from the
  # flow, as the census of scripts/synth.sh does.
  flow=(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ALY_BUILD="$build" ALY_TOP="$top")
  sources=$(cd "$out" && "${flow[@]}" print-VERILOG_FILES | sed -n 's/^VERILOG_FILES: //p')
  params=$(cd "$out" && "${flow[@]}" print-VERILOG_TOP_PARAMS | sed -n 's/^VERILOG_TOP_PARAMS: //p')
  libs=$(cd "$out" && "${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' | tr ' ' '\n' | grep -E "SEQ|fake" | tr '\n' ' ')
  if [ -z "$sources" ] || [ -z "$libs" ]; then
    echo "area: $build $top, no sources or libraries from the flow"
    failed=$((failed + 1))
    continue
  fi
  args=""
  set -- $params
  while [ $# -ge 2 ]; do
    args="$args -G $1=$2"
    shift 2
  done

  # Elaborate with the hierarchy kept and split the design into modules.
  # Each module is then mapped on its own, so the memory of one run is that
  # of the largest module and not of the unit.
  echo "area: $build build, top $top, elaboration, log in $out/elab.log"
  if ! yosys -q -l "$out/elab.log" -p "
      read_liberty -lib $libs;
      read_slang -DALY_ASAP7 -DSYNTHESIS --ignore-assertions --no-implicit-memories --keep-hierarchy --top $top $args $sources;
      hierarchy -top $top;
      proc;
      write_rtlil $out/elab.il" >/dev/null ||
    ! python3 "$root/syn/area_split.py" "$out/elab.il" "$out/modules"; then
    echo "area: elaboration FAILED for $top, see $out/elab.log"
    failed=$((failed + 1))
    continue
  fi

  # Map every module to generic gates without ABC and report it. ABC is
  # left out because it takes hours on the multiplier modules, and the flow
  # maps with its own script.
  : >"$out/stat.txt"
  : >"$out/stat_width.txt"
  count=$(wc -l <"$out/modules/modules.txt")
  number=0
  status=0
  while read -r file module; do
    number=$((number + 1))
    # ALY_AREA_MODULES maps only the modules whose names match it
    if [ -n "${ALY_AREA_MODULES:-}" ] && ! echo "$module" | grep -qE -- "$ALY_AREA_MODULES"; then
      continue
    fi
    echo "area: $top, module $number of $count, $module"
    {
      echo "read_liberty -lib $libs"
      echo "read_rtlil $file"
      echo "hierarchy -top $module"
      echo "synth -top $module -noabc"
      echo "tee -q -o ${file%.il}.stat stat"
      echo "tee -q -o ${file%.il}.width stat -width"
      echo "write_rtlil ${file%.il}.gates"
    } >"${file%.il}.ys"
    if ! yosys -q -l "${file%.il}.log" -s "${file%.il}.ys" >/dev/null; then
      echo "area: mapping FAILED for $module, see ${file%.il}.log"
      status=1
      break
    fi
    cat "${file%.il}.stat" >>"$out/stat.txt"
    cat "${file%.il}.width" >>"$out/stat_width.txt"
  done <"$out/modules/modules.txt"
  if [ "$status" -ne 0 ]; then
    failed=$((failed + 1))
    continue
  fi

  # roll the modules up into the top's submodules, or list the named ones,
  # then count the cells of the largest modules by source line
  mode=$top
  [ -z "${ALY_AREA_MODULES:-}" ] || mode=--list
  if ! python3 "$root/syn/area_table.py" "$out" "$mode" >"$out/account.txt" ||
    ! python3 "$root/syn/area_lines.py" "$out"/modules/*.gates >"$out/lines.txt"; then
    echo "area: table FAILED for $top"
    failed=$((failed + 1))
    continue
  fi
  rm -f "$out"/modules/*.gates "$out/elab.il"
  minutes=$((($(date +%s) - start) / 60))
  echo "area: $build $top done in $minutes min"
  cat "$out/account.txt"
done

if [ "$failed" -ne 0 ]; then
  echo "area: $failed tops FAILED"
  exit 1
fi
