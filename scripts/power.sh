#!/usr/bin/env bash
# Power of the small build's unit netlists at one-third load
set -uo pipefail

netlists=${1:?usage: power.sh <netlist folder> [work folder] [units]}
work=${2:-build/power}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)
units=("$@")
[ ${#units[@]} -gt 0 ] || units=(aly_rd aly_cfg aly_pm aly_llr aly_lin aly_wr aly_qr aly_mmse aly_kb_dispatch aly_kb aly_kb_collect)
test=power_one_third
seed=${ALY_POWER_SEED:-0}
period=$(sed -n 's/^set clock_period //p' "$root/syn/constraint.sdc")
: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
mkdir -p "$work"
work=$(cd "$work" && pwd)
netlists=$(cd "$netlists" 2>/dev/null && pwd) || {
  echo "power: FAIL, no netlist folder $1"
  exit 1
}
flow=(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ALY_BUILD=small)
stdcells=$(cd "$work" && "${flow[@]}" print-TC_NLDM_LIB_FILES | sed -n 's/^TC_NLDM_LIB_FILES: //p')
macros=$(cd "$work" && "${flow[@]}" print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')
if [ -z "$stdcells" ] || [ -z "$macros" ]; then
  echo "power: FAIL, no Liberty files from the flow"
  exit 1
fi
libs="$stdcells $macros"

# keep the units that have a netlist
present=()
for unit in "${units[@]}"; do
  if [ -s "$netlists/results/asap7/small_$unit/base/1_2_yosys.v" ]; then
    present+=("$unit")
  else
    echo "power: $unit not covered, no netlist in $netlists"
  fi
done
if [ ${#present[@]} -eq 0 ]; then
  echo "power: FAIL, no unit netlist found"
  exit 1
fi

# Run the test at RTL in the traced testbench, unless ALY_POWER_TRACE
# names the trace of an earlier run with its rtl.log beside it.
trace=${ALY_POWER_TRACE:-$work/top.vcd}
log=$(dirname "$trace")/rtl.log
if [ -z "${ALY_POWER_TRACE:-}" ]; then
  echo "power: building the traced small testbench, log in $work/tb_build.log"
  if ! ALY_TRACE=1 ALY_OUT="$work/tb" "$root/dv/tb/top/build.sh" small >"$work/tb_build.log" 2>&1; then
    echo "power: FAIL, testbench build, see $work/tb_build.log"
    exit 1
  fi
  echo "power: running $test seed $seed at RTL, log in $log"
  "$work/tb/Valy_top" +test=$test +seed="$seed" +trace="$trace" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1
fi
if ! grep -q "^PASS $test seed $seed:" "$log" 2>/dev/null || [ ! -s "$trace" ]; then
  echo "power: FAIL, $trace is not the trace of a passing $test seed $seed run"
  exit 1
fi
grep -E "^RESULT|^PASS|one slot of" "$log"

# split the trace into one stimulus per unit and build the replay
echo "power: splitting the trace for ${present[*]}"
if ! python3 "$root/dv/power/replay.py" "$trace" "$netlists" "$work" "${ALY_POWER_CYCLES:-0}" "${present[@]}" ||
  ! g++ -O2 -std=c++17 -o "$work/netsim" "$root/dv/power/netsim.cpp" >"$work/netsim.log" 2>&1; then
  echo "power: FAIL, trace split or replay build"
  exit 1
fi

# internal, switching, leakage and total of every group of a report
parse_power() {
  awk '$1 ~ /^(Sequential|Combinational|Clock|Macro|Pad|Total)$/ {
      for (column = 2; column <= 5; column++)
        if ($column !~ /^-?[0-9.]+(e[-+]?[0-9]+)?$/) exit 1
      print $1, $2, $3, $4, $5
      found[$1] = 1
    }
    END { exit length(found) != 6 }' "$1"
}

# replay one netlist and let OpenSTA compute its power
power_unit() {
  local unit=$1 dir=$work/$1
  local netlist=$netlists/results/asap7/small_$1/base/1_2_yosys.v
  rm -f "$dir/done"
  echo "power: replaying the $unit netlist, logs in $dir"
  if ! yosys -q -p "$(for lib in $libs; do echo "read_liberty -lib $lib;"; done)
      read_verilog $netlist; hierarchy -top $unit; attrmap -remove src -remove hdlname;
      write_json $dir/netlist.json" >"$dir/model.log" 2>&1 ||
    ! python3 "$root/dv/power/netsim.py" model "$netlist" "$dir/netlist.json" "$unit" \
      "$dir/model.txt" "$dir/saif.tmpl" $stdcells >>"$dir/model.log" 2>&1; then
    echo "power: $unit FAILED, gate model, see $dir/model.log"
    return 1
  fi
  rm -f "$dir/netlist.json"
  if ! timeout --foreground "${ALY_POWER_TIMEOUT:-14400}" "$work/netsim" "$dir/model.txt" \
    "$dir/stimulus.txt" "$dir/activity.txt" "$unit" >"$dir/sim.log" 2>&1 ||
    ! grep -q "^replay: $unit done" "$dir/sim.log" ||
    ! python3 "$root/dv/power/netsim.py" activity "$dir/saif.tmpl" "$dir/activity.txt" "$unit" \
      "$dir/activity.saif" "$dir/rtl_toggles.txt" >>"$dir/sim.log" 2>&1; then
    echo "power: $unit FAILED, netlist replay or output check, see $dir/sim.log"
    return 1
  fi
  grep "^netsim: .*output bits" "$dir/sim.log"

  # Give the period by a virtual clock instead of the SDC. OpenSTA takes the
  # activity of a pin on a defined clock from the clock itself, so with the
  # SDC clock on the clk port a closed gate would not show.
  cat >"$dir/power.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design $unit
create_clock -name clk -period $period
read_saif -scope $unit $dir/activity.saif
report_activity_annotation
report_power -digits 6
TCL
  sta -no_init -no_splash -exit "$dir/power.tcl" >"$dir/power.txt" 2>&1
  if grep -q "^Error" "$dir/power.txt" || ! parse_power "$dir/power.txt" >/dev/null; then
    echo "power: $unit FAILED, no complete power report in $dir/power.txt"
    return 1
  fi

  # Every pin must take its activity from the simulation. A pin left to
  # OpenSTA's default activity would make the figure a guess.
  local annotated unannotated
  annotated=$(awk '$1 == "saif" {print $2}' "$dir/power.txt")
  unannotated=$(awk '$1 == "unannotated" {print $2}' "$dir/power.txt")
  if [ -z "$annotated" ] || [ -z "$unannotated" ] || [ "$unannotated" -gt $((annotated / 100)) ]; then
    echo "power: $unit FAILED, ${unannotated:-unknown} pins without activity from the simulation (${annotated:-none} with)"
    return 1
  fi
  echo "power: $unit, $annotated pins annotated from the simulation, $unannotated not"
  touch "$dir/done"
}

# replay up to ALY_POWER_JOBS units at once
for unit in "${present[@]}"; do
  while [ "$(jobs -r | wc -l)" -ge "${ALY_POWER_JOBS:-1}" ]; do
    wait -n
  done
  power_unit "$unit" &
done
wait

# one line per unit in milliwatts, with the macros taken out of each column
echo "power: $test seed $seed, $(sed -n 's/^cycles //p' "$work/gates.txt") cycles of the small build at one-third load"
echo "power: typical corner, no clock tree and no wire capacitance (unplaced netlists), zero-delay replay without glitches"
printf "%-15s %10s %10s %10s %10s %10s %10s\n" unit internal switching leakage macros total gate_open
for unit in "${present[@]}"; do
  gate=$(awk -v u="$unit" '$1 == u {print $3}' "$work/gates.txt")
  if [ -f "$work/$unit/done" ] && [ -n "$gate" ] && groups=$(parse_power "$work/$unit/power.txt"); then
    echo "$groups" | awk -v unit="$unit" -v gate="$gate" '
      $1 == "Macro" { mi = $2; ms = $3; ml = $4; mt = $5 }
      $1 == "Total" { internal = $2; switching = $3; leakage = $4; total = $5 }
      END {
        printf "%-15s %10.4f %10.4f %10.4f %10.4f %10.4f %9.1f%%\n", unit,
          1e3 * (internal - mi), 1e3 * (switching - ms), 1e3 * (leakage - ml), 1e3 * mt, 1e3 * total, 100 * gate
      }'
  fi
done | tee "$work/rows.txt"
awk '{ for (column = 2; column <= 6; column++) sum[column] += $column }
  END { printf "%-15s %10.4f %10.4f %10.4f %10.4f %10.4f %10s\n", "total", sum[2], sum[3], sum[4], sum[5], sum[6], NR " units" }' "$work/rows.txt"
echo "power: milliwatts; gate_open is the fraction of cycles with an edge on the unit's own clock"

covered=$(grep -c . "$work/rows.txt")
if [ "$covered" -ne ${#units[@]} ]; then
  echo "power: FAIL, $covered of ${#units[@]} units covered"
  exit 1
fi
echo "power: report complete for $covered units"
