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
for tool in verilator iverilog vvp yosys sta python3; do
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

# Build the small testbench with unit port tracing. A copy of an earlier
# build is given as ALY_REUSE, so only the changed files are compiled again.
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
echo "power: running $test seed $seed at RTL, log in $work/rtl.log"
"$work/tb/Valy_top" +test=$test +seed="$seed" +trace="$work/top.vcd" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" >"$work/rtl.log" 2>&1
if ! grep -q "^PASS" "$work/rtl.log"; then
  echo "power: FAIL, the RTL run did not pass"
  tail -5 "$work/rtl.log"
  exit 1
fi
grep -E "^RESULT|^PASS|one slot of" "$work/rtl.log"

# split the trace into one stimulus per unit and count gated clock edges
echo "power: splitting the trace for ${present[*]}"
if ! python3 "$root/dv/power/replay.py" "$work/top.vcd" "$netlists" "$work" "$cycles" "${present[@]}"; then
  echo "power: FAIL, the trace could not be split"
  exit 1
fi
rm -f "$work/top.vcd"

# simulate one netlist and let OpenSTA compute its power
power_unit() {
  local unit=$1
  local dir=$work/$unit
  local netlist=$netlists/results/asap7/small_$unit/base/1_2_yosys.v
  rm -f "$dir/done"

  echo "power: simulating the $unit netlist, log in $dir/sim.log"
  if ! iverilog -g2012 -o "$dir/sim.vvp" -s tb "$dir/tb.v" "$netlist" "$work/cells.v" \
    "$root/dv/power/aly_clock_gate_model.v" "$root/dv/netlist/aly_macro_models.v" >"$dir/compile.log" 2>&1; then
    echo "power: $unit FAILED, compile errors in $dir/compile.log"
    return 1
  fi
  if ! timeout --foreground "${ALY_POWER_TIMEOUT:-14400}" vvp -n "$dir/sim.vvp" >"$dir/sim.log" 2>&1 ||
    ! grep -q "^replay: $unit done" "$dir/sim.log"; then
    echo "power: $unit FAILED, netlist simulation, see $dir/sim.log"
    return 1
  fi
  grep "^replay: $unit done" "$dir/sim.log"

  # Give the period by a virtual clock instead of the SDC. OpenSTA takes the
  # activity of a pin on a defined clock from the clock itself, so with the
  # SDC clock on the clk port a closed gate would not show.
  echo "power: OpenSTA power of $unit"
  cat >"$dir/power.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $netlist
link_design $unit
create_clock -name clk -period $period
read_vcd -scope tb/dut $dir/netlist.vcd
report_activity_annotation
report_power -digits 6
TCL
  sta -no_init -no_splash -exit "$dir/power.tcl" >"$dir/power.txt" 2>&1
  rm -f "$dir/netlist.vcd"
  if ! grep -q "^Total " "$dir/power.txt" || ! grep -q "^Macro " "$dir/power.txt"; then
    echo "power: $unit FAILED, no power report in $dir/power.txt"
    return 1
  fi

  # Every pin must take its activity from the simulation. A pin left to
  # OpenSTA's default activity would make the figure a guess.
  local annotated unannotated
  annotated=$(awk '$1 == "vcd" {print $2}' "$dir/power.txt")
  unannotated=$(awk '$1 == "unannotated" {print $2}' "$dir/power.txt")
  if [ -z "$annotated" ] || [ -z "$unannotated" ] || [ "$unannotated" -gt $((annotated / 100)) ]; then
    echo "power: $unit FAILED, ${unannotated:-unknown} pins without activity from the simulation (${annotated:-none} with)"
    return 1
  fi
  echo "power: $unit, $annotated pins annotated from the simulation, $unannotated not"
  touch "$dir/done"
}

# Build cell models from the Liberty functions. They simulate about four
# times faster in Icarus than the platform's Verilog models, whose flops are
# primitives with timing checks.
echo "power: cell models from the Liberty files"
stdcells=$(cd "$work" && "${flow[@]}" print-TC_NLDM_LIB_FILES | sed -n 's/^TC_NLDM_LIB_FILES: //p')
if ! yosys -q -p "$(for lib in $stdcells; do echo "read_liberty -ignore_miss_func $lib;"; done) write_verilog -noattr $work/cells.v" >"$work/cells.log" 2>&1; then
  echo "power: FAIL, cell models, see $work/cells.log"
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
echo "power: typical corner, no clock tree (pre-placement netlists), zero-delay simulation without glitches"
printf "%-15s %10s %10s %10s %10s %10s %10s\n" unit internal switching leakage macros total gate_open
rm -f "$work/rows.txt"
for unit in "${covered[@]}"; do
  row=$(awk -v unit="$unit" -v gate="$(awk -v u="$unit" '$1 == u {print $3}' "$work/gates.txt")" '
    $1 == "Macro" { macro = $5 }
    $1 == "Total" { internal = $2; switching = $3; leakage = $4; total = $5; found = 1 }
    END {
      if (!found) exit 1
      # the totals hold the macros, so take them out of each column
      printf "%-15s %10.4f %10.4f %10.4f %10.4f %10.4f %9.1f%%\n", unit,
        1e3 * (internal - mi), 1e3 * (switching - ms), 1e3 * (leakage - ml), 1e3 * macro,
        1e3 * total, 100 * gate
    }
    $1 == "Macro" { mi = $2; ms = $3; ml = $4 }' "$work/$unit/power.txt") || row=""
  if [ -n "$row" ]; then
    echo "$row" | tee -a "$work/rows.txt"
  else
    echo "power: $unit FAILED, unparsed power report"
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
echo "power: milliwatts; gate_open is the fraction of cycles with an edge on the unit's own clock"

for unit in "${absent[@]}"; do
  echo "power: $unit not covered, no netlist"
done
if [ $((failed + ${#absent[@]})) -ne 0 ]; then
  echo "power: FAIL, $failed units failed and ${#absent[@]} have no netlist"
  exit 1
fi
echo "power: report complete for ${#covered[@]} units"
