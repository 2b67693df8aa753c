#!/usr/bin/env bash
# Reset check of the unit netlists of a synthesis run
set -uo pipefail

build=${1:?usage: netlist.sh <build> <netlist folder> [work folder] [units]}
netlists=${2:?usage: netlist.sh <build> <netlist folder> [work folder] [units]}
work=${3:-build/netlist/$build}
shift $(($# < 3 ? $# : 3))
root=$(cd "$(dirname "$0")/.." && pwd)
limit=${ALY_NETLIST_LIMIT:-14000000}

case $build in
  large) units=(aly_cfg aly_pm aly_rd aly_wr aly_llr aly_lin aly_idft aly_white aly_mmse aly_qr
    aly_kb_dispatch aly_kb_collect aly_kb) ;;
  small) units=(aly_cfg aly_pm aly_rd aly_wr aly_llr aly_lin aly_mmse aly_qr
    aly_kb_dispatch aly_kb_collect aly_kb) ;;
  *)
    echo "netlist: unknown build $build"
    exit 2
    ;;
esac
[ $# -eq 0 ] || units=("$@")
: "${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
if [ ! -x /usr/bin/time ]; then
  echo "netlist: FAIL, /usr/bin/time not found"
  exit 1
fi
mkdir -p "$work"
work=$(cd "$work" && pwd)
summary=$work/summary.txt
failed=0
absent=0

for unit in "${units[@]}"; do
  netlist=$netlists/results/asap7/${build}_$unit/base/1_2_yosys.v
  if [ ! -s "$netlist" ]; then
    echo "netlist: $build $unit not checked, no netlist in $netlists"
    absent=$((absent + 1))
    continue
  fi

  # Run the check under a virtual memory limit, so that a netlist too large
  # for the machine stops with an allocation error instead of pushing the
  # shared machine out of memory.
  echo "netlist: $build $unit, log in $work/$unit.log"
  rm -f "$work/$unit.time"
  (ulimit -v "$limit" && /usr/bin/time -f "%e %M %x" -o "$work/$unit.time" \
    "$root/dv/netlist/run.sh" "$netlist" "$unit" "$work/$unit") >"$work/$unit.log" 2>&1
  read -r seconds kilobytes status < <(tail -n 1 "$work/$unit.time" 2>/dev/null) || true

  # judge by the testbench verdict alone
  if grep -q "^netlist: PASS" "$work/$unit.log" && [ "${status:-1}" = 0 ]; then
    verdict=pass
  else
    verdict=FAIL
    failed=$((failed + 1))
    grep -E "^netlist: FAIL|rror|alloc|Killed" "$work/$unit.log" | head -5
  fi
  controls=$(sed -n "s/^make_tb: .*, \([0-9]*\) control outputs checked:/\1/p" "$work/$unit.log")
  unknown=$(sed -n "s/^netlist: data output \(.*\) unknown after reset/\1/p" "$work/$unit.log" | sort -u | tr '\n' ' ')
  sed -i "/^$build $unit /d" "$summary" 2>/dev/null || true
  printf "%s %s %s controls %s seconds %s peak_gb %.2f unknown_data %s\n" "$build" "$unit" "$verdict" \
    "${controls:-none}" "${seconds:-none}" "$(awk -v k="${kilobytes:-0}" 'BEGIN {print k / 1048576}')" "${unknown:-none}" >>"$summary"
  tail -n 1 "$summary"
done

echo "netlist: summary in $summary"
if [ $((failed + absent)) -ne 0 ]; then
  echo "netlist: FAIL, $failed units failed and $absent have no netlist"
  exit 1
fi
echo "netlist: every unit passed"
