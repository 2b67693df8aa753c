#!/usr/bin/env bash
# Synthesis and slow-corner timing, unit by unit
set -uo pipefail

build=${1:-large}
work=${2:-build/syn/$build}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)

# Synthesize every unit of the build unless tops are named. The K-best
# array is synthesized as its dispatcher, collector and one engine, which
# come last because the engine takes longest. Only the large build holds
# the DFT-spread pair.
units=(aly_cfg aly_pm aly_rd aly_wr aly_llr aly_lin aly_idft aly_white aly_mmse aly_qr
  aly_kb_dispatch aly_kb_collect aly_kb)
if [ $# -gt 0 ]; then
  tops=("$@")
elif [ "$build" = large ]; then
  tops=("${units[@]}")
else
  tops=(aly_cfg aly_pm aly_rd aly_wr aly_llr aly_lin aly_mmse aly_qr aly_kb_dispatch aly_kb_collect aly_kb)
fi

case $build in
  large | small) ;;
  *)
    echo "synth: unknown build $build"
    exit 2
    ;;
esac
: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}
mkdir -p "$work"
work=$(cd "$work" && pwd)
summary=$work/summary.txt
failed=0

# find the netlist of a unit in the folders of earlier runs, where a later
# folder wins, and copy its statistics
earlier() {
  local top=$1 reports=$2 folder
  results=""
  for folder in $ALY_NETLISTS; do
    if [ -f "$folder/results/asap7/${build}_$top/base/1_2_yosys.v" ]; then
      results=$folder/results/asap7/${build}_$top/base
      cp "$folder/reports/asap7/${build}_$top/base/synth_stat.txt" "$reports/" 2>/dev/null
      cp "$folder/reports/asap7/${build}_$top/base/census.txt" "$reports/" 2>/dev/null
    fi
  done
  [ -n "$results" ]
}

for top in "${tops[@]}"; do
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ALY_BUILD="$build" ALY_TOP="$top")
  results=$work/results/asap7/${build}_$top/base
  reports=$work/reports/asap7/${build}_$top/base
  mkdir -p "$reports"
  start=$(date +%s)

  # time the netlist of an earlier run if one is named, else run the flow
  if [ -n "${ALY_NETLISTS:-}" ]; then
    if ! earlier "$top" "$reports"; then
      echo "synth: no netlist of $top in $ALY_NETLISTS"
      failed=$((failed + 1))
      continue
    fi
    echo "synth: $build build, top $top, netlist $results/1_2_yosys.v"
  else
    # multipliers and flop bits from a quick coarse pass
    echo "synth: $build build, top $top, census"
    if ! "$root/syn/area.py" "$build" "$top" "$reports" >"$reports/census.txt"; then
      echo "synth: census FAILED for $top, see $reports/census.log"
      failed=$((failed + 1))
      continue
    fi
    head -n 1 "$reports/census.txt"
    [ -z "${ALY_CENSUS_ONLY:-}" ] || continue

    # run the stock flow up to the synthesized database
    echo "synth: $build build, top $top, log in $work/synth_$top.log"
    # Cap the flow at 12 GB, or keep a lower limit that the caller set.
    if ! (cd "$work" && { ulimit -v 12000000 2>/dev/null || true; } && "${flow[@]}" synth) >"$work/synth_$top.log" 2>&1; then
      echo "synth: flow FAILED for $top"
      tail -20 "$work/synth_$top.log"
      failed=$((failed + 1))
      continue
    fi
    grep -E "Chip area|cells$" "$reports/synth_stat.txt" | tail -2 || true
  fi

  # load the netlist at the slow corner
  libs=$(cd "$work" && "${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  script=$work/timing_$top.tcl
  {
    echo "foreach lib {$libs} { read_liberty \$lib }"
    echo "read_verilog $results/1_2_yosys.v"
    echo "link_design $top"
    echo "read_sdc $root/syn/constraint.sdc"
    echo "set model $work/models/$top.lib"
  } >"$script"
  mkdir -p "$work/models"

  # Time data pins only, because the reset tree is not buffered before
  # placement and its recovery checks would hide the logic paths.
  cat >>"$script" <<'TCL'
set sta_recovery_removal_checks_enabled 0
report_worst_slack -max -digits 1
report_tns -digits 1

# group an endpoint by its top-level instance, or by its register name
proc endpoint_group {pin} {
  if {[string first / $pin] < 0} {
    return ports
  }
  regsub {/[^/]*$} $pin {} name
  regsub {^\\} $name {} name
  if {[regexp {^([^/]+)/} $name -> head]} {
    return $head
  }
  if {[regexp {^([^.]+)\.} $name -> head]} {
    return $head
  }
  regsub {\$.*$} $name {} name
  regsub {(\[[0-9]+\])+$} $name {} name
  return $name
}

# worst path and failing endpoint count of every group
set worst [dict create]
set count [dict create]
set total [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack] {
  set end [get_full_name [get_property $path endpoint]]
  set start [get_full_name [get_property $path startpoint]]
  set slack [get_property $path slack]
  set group [endpoint_group $end]
  if {![dict exists $total $group]} {
    dict set total $group 0
    dict set count $group 0
    dict set worst $group [list $slack $start $end]
  }
  dict incr total $group
  if {$slack < 0} {
    dict incr count $group
  }
}
puts "group worst_slack_ps failing_endpoints endpoints"
dict for {group entry} $worst {
  puts [format "  %-36s %10.1f %8d %8d" $group [lindex $entry 0] [dict get $count $group] [dict get $total $group]]
}

# full report of the worst path of each group
dict for {group entry} $worst {
  puts "path $group [format %.1f [lindex $entry 0]] from [lindex $entry 1] to [lindex $entry 2]"
  report_checks -path_delay max -from [lindex $entry 1] -to [lindex $entry 2] -format full -digits 1
}

# write the timing model that the boundary check links into the glue
write_timing_model -library_name [current_design]_model -cell_name [current_design] $model
TCL

  # time it with OpenSTA
  echo "synth: slow-corner timing of $top"
  if ! sta -no_init -no_splash -exit "$script" >"$reports/timing_wc.txt" 2>&1; then
    echo "synth: timing FAILED for $top"
    tail -20 "$reports/timing_wc.txt"
    failed=$((failed + 1))
    continue
  fi
  sed -n '/^group /,/^path /p' "$reports/timing_wc.txt" | grep -v "^path " | head -40

  # one summary line per unit: cells, area, flop bits, macros, multipliers, slack
  # a kept hierarchy ends the report with a section of totals
  totals=$work/stat_$top.txt
  if grep -q "=== design hierarchy ===" "$reports/synth_stat.txt"; then
    sed -n '/=== design hierarchy ===/,$p' "$reports/synth_stat.txt" >"$totals"
  else
    cp "$reports/synth_stat.txt" "$totals"
  fi
  cells=$(awk '$NF == "cells" {cells = $1} END {print cells}' "$totals")
  area=$(sed -n "s/^ *Chip area for .*module .*: //p" "$totals" | tail -n 1)
  flops=$(awk '$NF ~ /^(DFF|ASYNC_DFF|SDF|DHL|DLL)/ {sum += $1} END {print sum + 0}' "$totals")
  macros=$(awk '$NF ~ /^fake/ {sum += $1} END {print sum + 0}' "$totals")
  multipliers=$(sed -n 's/^census: .*, \([0-9]*\) multipliers.*/\1/p' "$reports/census.txt")
  wns=$(sed -n 's/^worst slack max //p' "$reports/timing_wc.txt" | head -n 1)
  minutes=$((($(date +%s) - start) / 60))
  sed -i "/^$build $top /d" "$summary" 2>/dev/null || true
  printf "%s %s cells %s area %s flop_bits %s macros %s multipliers %s worst_slack_ps %s minutes %s\n" \
    "$build" "$top" "$cells" "$area" "$flops" "$macros" "$multipliers" "$wns" "$minutes" >>"$summary"
  tail -n 1 "$summary"
  echo "synth: report in $reports/timing_wc.txt"
done

# Synthesize the glue of the top with every unit as a black box, time it
# with the unit models linked in and check that its outputs come from flops.
if [ $# -eq 0 ]; then
  top=aly_top
  [ "$build" = large ] || top=aly_top_small
  echo "synth: $build build, glue of $top, log in $work/synth_${top}_glue.log"
  if (cd "$work" && { ulimit -v 12000000 2>/dev/null || true; } && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    ALY_BUILD="$build" ALY_TOP="$top" ALY_BLACKBOXES="${units[*]}" \
    "results/asap7/${build}_${top}_glue/base/1_2_yosys.v") >"$work/synth_${top}_glue.log" 2>&1; then
    grep -E "cells$" "$work/reports/asap7/${build}_${top}_glue/base/synth_stat.txt" | head -1
  else
    echo "synth: glue FAILED for $top"
    failed=$((failed + 1))
  fi
  echo "synth: unit boundaries, report in $work/boundary.txt"
  if ! "$root/scripts/boundary.py" "$build" "$work/boundary" ${ALY_NETLISTS:-} "$work" | tee "$work/boundary.txt"; then
    failed=$((failed + 1))
  fi
  echo "synth: outputs of $top, report in $work/outputs.txt"
  if ! "$root/scripts/output_flops.py" "$build" "$work/outputs" ${ALY_NETLISTS:-} "$work" | tee "$work/outputs.txt"; then
    failed=$((failed + 1))
  fi
fi

echo "synth: summary in $summary"
cat "$summary" 2>/dev/null
if [ "$failed" -ne 0 ]; then
  echo "synth: $failed tops or checks FAILED"
  exit 1
fi
