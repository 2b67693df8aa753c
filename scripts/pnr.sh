#!/usr/bin/env bash
# Place and route, unit by unit
set -uo pipefail

build=${1:-large}
work=${2:-build/pnr/$build}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)

# Route every unit of the build unless units are named, smallest first
if [ $# -gt 0 ]; then
  tops=("$@")
elif [ "$build" = large ]; then
  tops=(aly_pm aly_cfg aly_wr aly_llr aly_rd aly_lin aly_idft aly_white aly_qr aly_mmse aly_kb_array)
else
  tops=(aly_pm aly_cfg aly_wr aly_llr aly_lin aly_rd aly_qr aly_mmse aly_kb_array)
fi

case $build in
  large | small) ;;
  *)
    echo "pnr: unknown build $build"
    exit 2
    ;;
esac
: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}
memory=${ALY_PNR_MEMORY_KB:-6000000}

# Run the flow on jemalloc. glibc keeps the memory that the detailed
# router frees after each batch of workers, and pin access spends much of
# its time in malloc and free. Freed address space is unmapped as well,
# because the limit below counts virtual memory. An empty
# ALY_PNR_ALLOCATOR runs the flow on glibc.
if [ -z "${ALY_PNR_ALLOCATOR+set}" ]; then
  ALY_PNR_ALLOCATOR=$({ ldconfig -p 2>/dev/null || /sbin/ldconfig -p; } | awk '/libjemalloc\.so\.2 /{print $NF; exit}')
  if [ -z "$ALY_PNR_ALLOCATOR" ]; then
    echo "pnr: no libjemalloc.so.2, install libjemalloc2 or set ALY_PNR_ALLOCATOR empty to run on glibc"
    exit 2
  fi
fi
if [ -n "$ALY_PNR_ALLOCATOR" ]; then
  if [ ! -r "$ALY_PNR_ALLOCATOR" ]; then
    echo "pnr: cannot read the allocator $ALY_PNR_ALLOCATOR"
    exit 2
  fi
  export LD_PRELOAD=$ALY_PNR_ALLOCATOR
  export MALLOC_CONF=retain:false,dirty_decay_ms:1000,muzzy_decay_ms:0
  echo "pnr: flow runs on $ALY_PNR_ALLOCATOR"
else
  echo "pnr: flow runs on glibc malloc"
fi

# Stop after detailed placement when ALY_PNR_STAGE is place, for units
# whose router does not fit the machine.
export ALY_PNR_STAGE=${ALY_PNR_STAGE:-route}
case $ALY_PNR_STAGE in
  route) target=route stem=5_4_pnr_report ;;
  place) target=place stem=3_7_pnr_report ;;
  *)
    echo "pnr: unknown stage $ALY_PNR_STAGE"
    exit 2
    ;;
esac
mkdir -p "$work"
work=$(cd "$work" && pwd)
summary=$work/summary.txt
failed=0

for top in "${tops[@]}"; do
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ALY_BUILD="$build" ALY_TOP="$top")
  results=$work/results/asap7/${build}_$top/base
  reports=$work/reports/asap7/${build}_$top/base
  figures=$reports/pnr_figures.txt
  sed -i "/^$build $top /d" "$summary" 2>/dev/null || true
  rm -f "$figures" "$reports/pnr_row.rst" "$reports/pnr_place_row.rst"

  # run the stock flow through detailed route, or through placement
  echo "pnr: $build build, unit $top, $target stage, log in $work/pnr_$top.log"
  (cd "$work" && ulimit -v "$memory" && "${flow[@]}" "$target") >"$work/pnr_$top.log" 2>&1
  routed=$?

  # check the synthesized netlist out of reset from X
  netlist=FAIL
  if [ -s "$results/1_2_yosys.v" ]; then
    echo "pnr: reset check of the $top netlist"
    if "$root/dv/netlist/run.sh" "$results/1_2_yosys.v" "$top" "$work/netlist/$top" >"$work/netlist_$top.log" 2>&1; then
      netlist=PASS
    fi
    grep -E "^netlist: (PASS|FAIL)" "$work/netlist_$top.log" || echo "netlist: FAIL, no verdict in $work/netlist_$top.log"
  fi

  if [ "$routed" -ne 0 ]; then
    echo "pnr: flow FAILED for $top"
    tail -20 "$work/pnr_$top.log"
    printf "%s %s FAIL flow stopped, see pnr_%s.log, netlist_reset %s\n" "$build" "$top" "$top" "$netlist" >>"$summary"
    failed=$((failed + 1))
    continue
  fi

  # extract and time the unit at both corners
  echo "pnr: timing of $top after $target"
  if ! (cd "$work" && ulimit -v "$memory" && ALY_PNR_REPORT="$figures" \
    "${flow[@]}" run RUN_SCRIPT="$root/scripts/pnr_report.tcl" RUN_LOG_NAME_STEM=$stem) \
    >"$reports/pnr_timing.txt" 2>&1 || [ ! -s "$figures" ]; then
    echo "pnr: timing FAILED for $top"
    tail -20 "$reports/pnr_timing.txt"
    printf "%s %s FAIL timing stopped, see %s\n" "$build" "$top" "$reports/pnr_timing.txt" >>"$summary"
    failed=$((failed + 1))
    continue
  fi

  # judge the unit from the flow's reports, and add its table row
  if ! python3 "$root/scripts/pnr_table.py" "$root" "$work" "$build" "$top" "$ALY_PNR_STAGE" >>"$summary"; then
    failed=$((failed + 1))
  fi
  tail -n 1 "$summary"
  echo "pnr: paths in $reports/pnr_timing.txt"
done

# collect the table rows of every unit judged so far
cat "$work"/reports/asap7/*/base/pnr_row.rst >"$work/table.rst" 2>/dev/null
cat "$work"/reports/asap7/*/base/pnr_place_row.rst >"$work/table_place.rst" 2>/dev/null
echo "pnr: summary in $summary, table rows in $work/table.rst and $work/table_place.rst"
cat "$summary" 2>/dev/null
if [ "$failed" -ne 0 ]; then
  echo "pnr: $failed units FAILED"
  exit 1
fi
