#!/usr/bin/env bash
# Reset check of a synthesized unit netlist in Icarus Verilog
set -uo pipefail

netlist=$1
top=$2
work=${3:-build/netlist/$top}
mode=${4:-reset}
here=$(cd "$(dirname "$0")" && pwd)
: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

if ! command -v iverilog >/dev/null; then
  echo "netlist: FAIL, iverilog not found"
  exit 1
fi
if [ ! -s "$netlist" ]; then
  echo "netlist: FAIL, no netlist at $netlist"
  exit 1
fi
mkdir -p "$work"

# generate the testbench from the netlist ports
python3 "$here/make_tb.py" "$netlist" "$top" "$work/tb_$top.v" "$mode" || exit 1

# compile against the platform cell models and the macro models
echo "netlist: compiling $top"
if ! iverilog -g2012 -o "$work/$top.vvp" -s tb "$work/tb_$top.v" "$netlist" \
  "$here/aly_macro_models.v" "$cells"/*RVT*.v "$cells/empty.v" >"$work/compile.log" 2>&1; then
  echo "netlist: FAIL, compile errors in $work/compile.log"
  tail -20 "$work/compile.log"
  exit 1
fi

# run from X and judge by the testbench verdict
echo "netlist: simulating $top"
vvp -n "$work/$top.vvp" | tee "$work/sim.log" | grep -v "^warning" | tail -40
grep -q "^netlist: PASS" "$work/sim.log"
