#!/usr/bin/env bash
# Power of the small build's unit netlists at one-third load
set -uo pipefail

netlists=${1:?usage: power.sh <netlist folder> [work folder] [units]}
work=${2:-build/power}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)
if [ $# -gt 0 ]; then
  units=("$@")
else
  units=(aly_rd aly_cfg aly_pm aly_llr aly_lin aly_wr aly_qr aly_mmse aly_kb_dispatch aly_kb aly_kb_collect)
fi
test=power_one_third
seed=${ALY_POWER_SEED:-0}
cycles=${ALY_POWER_CYCLES:-0}
period=$(sed -n 's/^set clock_period //p' "$root/syn/constraint.sdc")

: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
for tool in g++ yosys sta python3; do
  if ! command -v $tool >/dev/null; then
    echo "power: FAIL, $tool not found"
    exit 1
  fi
done
netlists=$(cd "$netlists" 2>/dev/null && pwd) || {
  echo "power: FAIL, no netlist folder $1"
  exit 1
}
mkdir -p "$work"
work=$(cd "$work" && pwd)
flow=(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ALY_BUILD=small)
libs=$(cd "$work" && "${flow[@]}" print-TC_NLDM_LIB_FILES print-ADDITIONAL_LIBS |
  sed -n 's/^\(TC_NLDM_LIB_FILES\|ADDITIONAL_LIBS\): //p' | tr '\n' ' ')
stdcells=$(cd "$work" && "${flow[@]}" print-TC_NLDM_LIB_FILES | sed -n 's/^TC_NLDM_LIB_FILES: //p')
if [ -z "$stdcells" ] || [ -z "$libs" ]; then
  echo "power: FAIL, no Liberty files from the flow"
  exit 1
fi
failed=0

# split the units into those with a netlist and those without
present=()
absent=()
for unit in "${units[@]}"; do
  if [ -s "$netlists/results/asap7/small_$unit/base/1_2_yosys.v" ]; then
    present+=("$unit")
  else
    absent+=("$unit")
    echo "power: $unit not covered, no netlist in $netlists"
  fi
done
if [ ${#present[@]} -eq 0 ]; then
  echo "power: FAIL, no unit netlist found"
  exit 1
fi

# Build the small testbench with unit port tracing and run the one-third
# load slot at RTL, unless ALY_POWER_TRACE names the trace of an earlier
# run, whose rtl.log must lie beside it.
trace=${ALY_POWER_TRACE:-}
if [ -n "$trace" ]; then
  log=$(dirname "$trace")/rtl.log
  if [ ! -s "$trace" ] || ! grep -q "^PASS $test seed $seed:" "$log" 2>/dev/null; then
    echo "power: FAIL, $trace is not the trace of a passing $test seed $seed run"
    exit 1
  fi
  echo "power: using the RTL trace $trace"
  grep -E "^RESULT|^PASS|one slot of" "$log"
else
  # A copy of an earlier build is given as ALY_REUSE, so only the changed
  # files are compiled again.
  reuse=""
  if [ -x "$work/tb/Valy_top" ]; then
    rm -rf "$work/tb_reuse"
    cp -a "$work/tb" "$work/tb_reuse"
    reuse=$work/tb_reuse
  fi
  echo "power: building the traced small testbench, log in $work/tb_build.log"
  if ! ALY_TRACE=1 ALY_OUT="$work/tb" ALY_REUSE="$reuse" "$root/dv/tb/top/build.sh" small >"$work/tb_build.log" 2>&1; then
    echo "power: FAIL, testbench build, see $work/tb_build.log"
    tail -20 "$work/tb_build.log"
    exit 1
  fi

  # run the one-third load slot at RTL and record the unit ports
  trace=$work/top.vcd
  echo "power: running $test seed $seed at RTL, log in $work/rtl.log"
  "$work/tb/Valy_top" +test=$test +seed="$seed" +trace="$trace" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >"$work/rtl.log" 2>&1
  if ! grep -q "^PASS" "$work/rtl.log"; then
    echo "power: FAIL, the RTL run did not pass"
    tail -5 "$work/rtl.log"
    exit 1
  fi
  grep -E "^RESULT|^PASS|one slot of" "$work/rtl.log"
fi

# split the trace into one stimulus per unit and count gated clock edges
echo "power: splitting the trace for ${present[*]}"
if ! python3 "$root/dv/power/replay.py" "$trace" "$netlists" "$work" "$cycles" "${present[@]}"; then
  echo "power: FAIL, the trace could not be split"
  exit 1
fi

# replay one netlist and let OpenSTA compute its power
power_unit() {
  local unit=$1
  local dir=$work/$unit
  local netlist=$netlists/results/asap7/small_$unit/base/1_2_yosys.v
  if [ ! -s "$dir/stimulus.txt" ]; then
    rm -f "$dir/done"
    echo "power: $unit FAILED, no stimulus from the trace"
    return 1
  fi

  # With ALY_POWER_REUSE=1 a unit keeps the report of an earlier run made
  # from the same netlist, stimulus and simulator source.
  local key
  key=$(cat "$netlist" "$dir/stimulus.txt" "$root/dv/power/netsim.cpp" | sha1sum | cut -d" " -f1)
  if [ "${ALY_POWER_REUSE:-0}" = 1 ] && [ "$(cat "$dir/done" 2>/dev/null)" = "$key" ] &&
    parse_power "$dir/power.txt" >/dev/null && grep -q "^netsim: .*output bits" "$dir/sim.log"; then
    echo "power: $unit keeps its report of an earlier run with the same inputs"
    grep "^netsim: .*output bits" "$dir/sim.log"
    return 0
  fi
  rm -f "$dir/done" "$dir/activity.txt" "$dir/activity.saif"

  # bit-level netlist and gate model
  echo "power: reading the $unit netlist, log in $dir/model.log"
  if ! yosys -q -p "$(for lib in $libs; do echo "read_liberty -lib $lib;"; done)
      read_verilog $netlist; hierarchy -top $unit; attrmap -remove src -remove hdlname;
      write_json $dir/netlist.json" >"$dir/model.log" 2>&1 ||
    ! python3 "$root/dv/power/netsim.py" model "$netlist" "$dir/netlist.json" "$unit" \
      "$dir/model.txt" "$dir/saif.tmpl" $stdcells >>"$dir/model.log" 2>&1; then
    echo "power: $unit FAILED, gate model, see $dir/model.log"
    return 1
  fi
  rm -f "$dir/netlist.json"
  grep "^netsim:" "$dir/model.log"

  echo "power: replaying the $unit netlist, log in $dir/sim.log"
  if ! timeout --foreground "${ALY_POWER_TIMEOUT:-14400}" "$work/netsim" "$dir/model.txt" \
    "$dir/stimulus.txt" "$dir/activity.txt" "$unit" >"$dir/sim.log" 2>&1 ||
    ! grep -q "^replay: $unit done" "$dir/sim.log"; then
    echo "power: $unit FAILED, netlist replay, see $dir/sim.log"
    tail -3 "$dir/sim.log"
    return 1
  fi
  grep "^replay: $unit done" "$dir/sim.log"
  if ! python3 "$root/dv/power/netsim.py" activity "$dir/saif.tmpl" "$dir/activity.txt" "$unit" \
    "$dir/activity.saif" "$dir/rtl_toggles.txt" >>"$dir/sim.log" 2>&1; then
    echo "power: $unit FAILED, pin activity or output check, see $dir/sim.log"
    grep "^netsim: .*output" "$dir/sim.log"
    return 1
  fi
  grep "^netsim: .*output bits" "$dir/sim.log"

  # Give the period by a virtual clock instead of the SDC. OpenSTA takes the
  # activity of a pin on a defined clock from the clock itself, so with the
  # SDC clock on the clk port a closed gate would not show.
  echo "power: OpenSTA power of $unit"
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
  rm -f "$dir/activity.saif"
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
  echo "$key" >"$dir/done"
}

# Internal, switching, leakage and total of every group of the report, one
# line each. Every group must be there with four numbers.
parse_power() {
  awk '
    $1 ~ /^(Sequential|Combinational|Clock|Macro|Pad|Total)$/ {
      if (NF < 5) exit 1
      for (column = 2; column <= 5; column++)
        if ($column !~ /^-?[0-9.]+(e[-+]?[0-9]+)?$/) exit 1
      print $1, $2, $3, $4, $5
      found[$1] = 1
    }
    END {
      if (!(found["Sequential"] && found["Combinational"] && found["Clock"] && found["Macro"] && found["Pad"] && found["Total"])) exit 1
    }' "$1"
}

# The gate model simulator is built once per run
echo "power: building the gate-level replay"
if ! g++ -O2 -std=c++17 -o "$work/netsim" "$root/dv/power/netsim.cpp" >"$work/netsim.log" 2>&1; then
  echo "power: FAIL, replay build, see $work/netsim.log"
  exit 1
fi

# run up to ALY_POWER_JOBS units at once
jobs=${ALY_POWER_JOBS:-1}
for unit in "${present[@]}"; do
  while [ "$(jobs -r | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  power_unit "$unit" &
done
wait
covered=()
for unit in "${present[@]}"; do
  if [ -f "$work/$unit/done" ]; then
    covered+=("$unit")
  else
    failed=$((failed + 1))
  fi
done

# one line per unit, macros apart, in milliwatts
echo
echo "power: $test seed $seed, $(sed -n 's/^cycles //p' "$work/gates.txt") cycles of the small build at one-third load"
echo "power: typical corner, no clock tree and no wire capacitance (unplaced netlists), zero-delay replay without glitches"
printf "%-15s %10s %10s %10s %10s %10s %10s\n" unit internal switching leakage macros total gate_open
rm -f "$work/rows.txt"
for unit in "${covered[@]}"; do
  gate=$(awk -v u="$unit" '$1 == u {print $3}' "$work/gates.txt")
  row=""
  if [ -n "$gate" ] && groups=$(parse_power "$work/$unit/power.txt"); then
    # the totals hold the macros, so take them out of each column
    row=$(echo "$groups" | awk -v unit="$unit" -v gate="$gate" '
      $1 == "Macro" { mi = $2; ms = $3; ml = $4; mt = $5 }
      $1 == "Total" { internal = $2; switching = $3; leakage = $4; total = $5 }
      END {
        printf "%-15s %10.4f %10.4f %10.4f %10.4f %10.4f %9.1f%%\n", unit,
          1e3 * (internal - mi), 1e3 * (switching - ms), 1e3 * (leakage - ml), 1e3 * mt,
          1e3 * total, 100 * gate
      }')
  fi
  if [ -n "$row" ]; then
    echo "$row" | tee -a "$work/rows.txt"
  else
    echo "power: $unit FAILED, unparsed power report or no gate count"
    failed=$((failed + 1))
  fi
done

# The K-best array of the small build is its dispatcher, one engine and its
# collector, synthesized apart, so its row is their sum.
if [ "$(grep -cE "^aly_kb(_dispatch|_collect)? " "$work/rows.txt" 2>/dev/null)" = 3 ]; then
  awk '$1 ~ /^aly_kb(_dispatch|_collect)?$/ {
      for (column = 2; column <= 6; column++) sum[column] += $column
      if ($1 == "aly_kb") gate = $7
    }
    END {
      printf "%-15s %10.4f %10.4f %10.4f %10.4f %10.4f %10s\n", "aly_kb_array", sum[2], sum[3], sum[4], sum[5], sum[6], gate
    }' "$work/rows.txt"
fi
if [ -s "$work/rows.txt" ]; then
  awk '{ for (column = 2; column <= 6; column++) sum[column] += $column; units++ }
    END {
      printf "%-15s %10.4f %10.4f %10.4f %10.4f %10.4f %10s\n", "total", sum[2], sum[3], sum[4], sum[5], sum[6], units " units"
    }' "$work/rows.txt"
fi
echo "power: milliwatts; gate_open is the fraction of cycles with an edge on the unit's own clock"

for unit in "${absent[@]}"; do
  echo "power: $unit not covered, no netlist"
done
if [ $((failed + ${#absent[@]})) -ne 0 ]; then
  echo "power: FAIL, $failed units failed and ${#absent[@]} have no netlist"
  exit 1
fi
echo "power: report complete for ${#covered[@]} units"
