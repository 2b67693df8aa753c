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
  tops=(aly_pm aly_cfg aly_wr aly_rd aly_llr aly_lin aly_idft aly_white aly_mmse aly_qr aly_kb_array)
else
  tops=(aly_pm aly_cfg aly_wr aly_rd aly_llr aly_lin aly_mmse aly_qr aly_kb_array)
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
mkdir -p "$work"
work=$(cd "$work" && pwd)
summary=$work/summary.txt
failed=0

# pass or fail one figure, and keep the reason
check() {
  local name=$1 value=$2 test=$3
  if [ -z "$value" ] || ! awk -v v="$value" "BEGIN { exit !($test) }"; then
    reasons="$reasons $name=${value:-missing}"
  fi
}

for top in "${tops[@]}"; do
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ALY_BUILD="$build" ALY_TOP="$top")
  results=$work/results/asap7/${build}_$top/base
  reports=$work/reports/asap7/${build}_$top/base
  figures=$reports/pnr_figures.txt
  start=$(date +%s)
  sed -i "/^$build $top /d" "$summary" 2>/dev/null || true

  # run the stock flow through detailed route
  echo "pnr: $build build, unit $top, log in $work/pnr_$top.log"
  (cd "$work" && ulimit -v "$memory" && "${flow[@]}" route) >"$work/pnr_$top.log" 2>&1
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

  # extract and time the routed unit at both corners
  echo "pnr: extraction and timing of $top"
  if ! (cd "$work" && ulimit -v "$memory" && ALY_PNR_REPORT="$figures" \
    "${flow[@]}" run RUN_SCRIPT="$root/scripts/pnr_report.tcl" RUN_LOG_NAME_STEM=5_4_pnr_report) \
    >"$reports/pnr_timing.txt" 2>&1 || [ ! -s "$figures" ]; then
    echo "pnr: timing FAILED for $top"
    tail -20 "$reports/pnr_timing.txt"
    printf "%s %s FAIL timing stopped, see %s\n" "$build" "$top" "$reports/pnr_timing.txt" >>"$summary"
    failed=$((failed + 1))
    continue
  fi

  # router violations from the last detailed-route report
  violations=$(grep -c "violation type" "$reports/5_route_drc.rpt" 2>/dev/null)
  echo "drc_violations ${violations:-0}" >>"$figures"
  minutes=$((($(date +%s) - start) / 60))
  elapsed=$(cd "$work" && "${flow[@]}" elapsed 2>/dev/null | awk '/^Total/ {print $2}')
  echo "flow_seconds ${elapsed:-unknown}" >>"$figures"

  # judge the unit
  figure() { awk -v name="$1" '$1 == name {print $2}' "$figures"; }
  reasons=""
  check unrouted_nets "$(figure unrouted_nets)" "v == 0"
  [ "$netlist" = PASS ] || reasons="$reasons netlist_reset=FAIL"
  check drc_violations "$(figure drc_violations)" "v == 0"
  for corner in WC BC; do
    for kind in setup hold; do
      check ${corner}_${kind}_wns_ps "$(figure ${corner}_${kind}_wns_ps)" "v >= 0"
    done
  done
  verdict=PASS
  if [ -n "$reasons" ]; then
    verdict=FAIL
    failed=$((failed + 1))
  fi

  # one summary line per unit
  line="$build $top $verdict"
  for name in cells macros area_um2 utilization_pct routed_nets unrouted_nets drc_violations \
    WC_setup_wns_ps WC_setup_tns_ps WC_hold_wns_ps WC_hold_tns_ps \
    BC_setup_wns_ps BC_setup_tns_ps BC_hold_wns_ps BC_hold_tns_ps flow_seconds; do
    line="$line $name $(figure $name)"
  done
  echo "$line netlist_reset $netlist minutes $minutes${reasons:+ failing$reasons}" >>"$summary"
  tail -n 1 "$summary"
  echo "pnr: paths in $reports/pnr_timing.txt"
done

echo "pnr: summary in $summary"
cat "$summary" 2>/dev/null
if [ "$failed" -ne 0 ]; then
  echo "pnr: $failed units FAILED"
  exit 1
fi
