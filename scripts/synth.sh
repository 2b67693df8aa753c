#!/usr/bin/env bash
# Synthesis and slow-corner timing
set -euo pipefail

build=${1:-large}
work=${2:-build/syn}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)

# Synthesize the whole build unless units are named.
if [ $# -gt 0 ]; then
  tops=("$@")
elif [ "$build" = small ]; then
  tops=(aly_top_small)
else
  tops=(aly_top)
fi

: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}
mkdir -p "$work"
work=$(cd "$work" && pwd)

for top in "${tops[@]}"; do
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ALY_BUILD="$build" ALY_TOP="$top")
  results=$work/results/asap7/${build}_$top/base
  reports=$work/reports/asap7/${build}_$top/base

  # run the stock flow up to the synthesized database
  echo "synth: $build build, top $top, log in $work/synth_$top.log"
  if ! (cd "$work" && ulimit -v 12000000 && "${flow[@]}" synth) >"$work/synth_$top.log" 2>&1; then
    echo "synth: flow FAILED for $top"
    tail -20 "$work/synth_$top.log"
    exit 1
  fi
  grep -E "Chip area|cells" "$reports/synth_stat.txt" | tail -3 || true

  # load the netlist at the slow corner
  libs=$(cd "$work" && "${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  script=$work/timing_$top.tcl
  {
    echo "foreach lib {$libs} { read_liberty \$lib }"
    echo "read_verilog $results/1_2_yosys.v"
    echo "link_design $top"
    echo "read_sdc $root/syn/constraint.sdc"
  } >"$script"

  # report the worst paths of each unit, named by its instance
  # Time data pins only, because the reset tree is not buffered before
  # placement and its recovery checks would hide the logic paths.
  cat >>"$script" <<'TCL'
set sta_recovery_removal_checks_enabled 0
report_wns
report_tns
set worst [dict create]
set count [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 200000 -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack] {
  set end [get_full_name [get_property $path endpoint]]
  set start [get_full_name [get_property $path startpoint]]
  set slack [get_property $path slack]
  set unit ports
  if {[string first / $end] >= 0} {
    regexp {^\\?([^/.]+)} $end -> unit
  }
  if {![dict exists $count $unit]} {
    dict set count $unit 0
  }
  if {$slack < 0} {
    dict incr count $unit
  }
  if {![dict exists $worst $unit] || [llength [dict get $worst $unit]] < 3} {
    dict lappend worst $unit [list $slack $start $end]
  }
}
puts "unit worst_slack_ps failing_endpoints"
dict for {unit paths} $worst {
  puts [format "  %-16s %10.1f %8d" $unit [lindex $paths 0 0] [dict get $count $unit]]
}
dict for {unit paths} $worst {
  foreach entry $paths {
    puts "path $unit [lindex $entry 0] from [lindex $entry 1] to [lindex $entry 2]"
    report_checks -path_delay max -to [lindex $entry 2] -format full -digits 1
  }
}
TCL

  # time it with OpenSTA
  echo "synth: slow-corner timing of $top"
  if ! sta -no_init -no_splash -exit "$script" >"$reports/timing_wc.txt" 2>&1; then
    echo "synth: timing FAILED for $top"
    tail -20 "$reports/timing_wc.txt"
    exit 1
  fi
  grep -E "^(wns|tns|unit|  [a-z_])" "$reports/timing_wc.txt" || true
  echo "synth: report in $reports/timing_wc.txt"
done
