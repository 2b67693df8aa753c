#!/usr/bin/env python3
# Unit boundary timing

import fnmatch
import hashlib
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SDC = ROOT / "syn" / "constraint.sdc"
TOPS = {"large": "aly_top", "small": "aly_top_small"}
UNITS = ["aly_cfg", "aly_pm", "aly_rd", "aly_qr", "aly_mmse", "aly_idft", "aly_white", "aly_lin",
         "aly_kb_dispatch", "aly_kb", "aly_kb_collect", "aly_llr", "aly_wr"]
ROUNDS = 8
NUMBER = r"-?[0-9.]+(?:e[+-]?[0-9]+)?|INF"

UNIT_TCL = """
foreach lib {%(libs)s} { read_liberty $lib }
read_verilog %(netlist)s
link_design %(top)s
read_sdc %(sdc)s
set sta_recovery_removal_checks_enabled 0
set report [open %(report)s w]
puts $report "output_max $output_max"
foreach {unit port direction delay} $port_budgets {
  if {$unit eq [current_design]} {
    puts $report "pair $port $direction $delay"
  }
}

# flop-to-port delays, with the input delays removed
unset_input_delay -clock clk $timed_inputs
set_output_delay -max 0 -clock clk $timed_outputs
set arrivals [dict create]
foreach path [find_timing_paths -to $timed_outputs -path_delay max -group_path_count 100000000 -endpoint_path_count 1] {
  set arrival [get_property [lindex [get_property $path points] end] arrival]
  puts $report "limit [expr {[get_property $path slack] + $arrival}]"
  dict set arrivals [get_full_name [get_property $path endpoint]] "$arrival [get_full_name [get_property $path startpoint]]"
}
foreach port $timed_outputs {
  set name [get_full_name $port]
  if {[dict exists $arrivals $name]} {
    puts $report "out $name [dict get $arrivals $name]"
  } else {
    puts $report "out $name - -"
  }
}

# Input-to-output paths that no flop cuts. Every input in the fanin of
# such an output is then timed to it on its own.
set_input_delay -max 0 -clock clk $timed_inputs
set through_outputs {}
foreach path [find_timing_paths -from $timed_inputs -to $timed_outputs -path_delay max -group_path_count 100000000 -endpoint_path_count 1] {
  lappend through_outputs [get_property $path endpoint]
}
set input_names [dict create]
foreach port $timed_inputs {
  dict set input_names [get_full_name $port] 1
}
set sources [dict create]
if {[llength $through_outputs] > 0} {
  foreach pin [get_fanin -to $through_outputs -startpoints_only -flat] {
    if {[dict exists $input_names [get_full_name $pin]]} {
      dict set sources [get_full_name $pin] 1
    }
  }
}
foreach name [dict keys $sources] {
  foreach path [find_timing_paths -from [get_ports $name] -to $through_outputs -path_delay max -group_path_count 100000000 -endpoint_path_count 1] {
    set arrival [get_property [lindex [get_property $path points] end] arrival]
    puts $report "thru $name [get_full_name [get_property $path endpoint]] $arrival"
  }
}

# Port-to-flop delays come from the slack of each input, with the output
# delays removed. An input without loads also reads 0, so a zero is checked
# for a path.
unset_output_delay -clock clk $timed_outputs
set slacks [dict create]
foreach port $timed_inputs {
  dict set slacks [get_full_name $port] [get_property $port slack_max]
}
dict for {name slack} $slacks {
  if {$slack == 0 && [llength [find_timing_paths -from [get_ports $name] -path_delay max]] == 0} {
    set slack INF
  }
  puts $report "in $name $slack"
}
puts $report "done"
close $report
"""

GLUE_TCL = """
foreach lib {%(libs)s} { read_liberty $lib }
read_verilog %(netlist)s
link_design %(top)s
read_sdc %(sdc)s
set sta_recovery_removal_checks_enabled 0
puts "wire $wire_max"

# Unit pins take the unit figures. Top ports are timed in the units.
unset_input_delay -clock clk [delete_from_list [all_inputs] [get_ports clk]]
unset_output_delay -clock clk [all_outputs]
source %(delays)s

# worst path of every endpoint
foreach path [find_timing_paths -path_delay max -group_path_count 100000000 -endpoint_path_count 1] {
  set arrival [get_property [lindex [get_property $path points] end] arrival]
  puts "end [get_full_name [get_property $path endpoint]] [get_property $path slack] $arrival [get_full_name [get_property $path startpoint]]"
}
puts "done"
"""


def fail_exit(message):
    print(f"boundary: {message}")
    sys.exit(2)


def run(command, log):
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode == 0


def sources(build):
    listed = []
    for line in (ROOT / "rtl" / f"{build}.f").read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            listed += [str(ROOT / name) for name in (ROOT / line[3:]).read_text().split()]
        elif line:
            listed.append(str(ROOT / line))
    return listed


def liberty_files(build):
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        fail_exit("set FLOW_HOME to the flow folder of OpenROAD-flow-scripts")
    result = subprocess.run(
        ["make", "-s", "-f", f"{flow}/Makefile", f"DESIGN_CONFIG={ROOT}/syn/config.mk",
         f"ALY_BUILD={build}", "print-WC_LIB_FILES"],
        capture_output=True, text=True, cwd="/tmp")
    match = re.search(r"^WC_LIB_FILES: (.*)$", result.stdout, re.M)
    if not match:
        fail_exit("cannot read the slow-corner libraries from the flow")
    return match.group(1).split()


def netlist(folders, build, name):
    found = [folder / "results" / "asap7" / f"{build}_{name}" / "base" / "1_2_yosys.v"
             for folder in folders]
    found = [path for path in found if path.is_file()]
    return found[-1] if found else None


def bus(name):
    return re.sub(r"\[[0-9]+\]$", "", name)


def register(name):
    return bus(re.sub(r"\$.*$", "", re.sub(r"/[^/]*$", "", name)))


def connectivity(build, top, out):
    """Unit pins of the top, elaborated from the RTL with the units as black boxes."""
    boxes = " ".join(f"--blackboxed-module {unit}" for unit in UNITS)
    script = (f"read_slang -DSYNTHESIS --ignore-assertions --no-implicit-memories "
              f"--keep-hierarchy --top {top} {boxes} {' '.join(sources(build))}; "
              f"hierarchy -top {top}; proc; flatten; opt_clean; "
              f"write_json {out}/{top}.json; write_verilog -blackboxes {out}/{top}_units.v")
    if not run(["yosys", "-q", "-p", script], out / f"{top}_json.log"):
        fail_exit(f"Yosys could not elaborate {top}, see {out}/{top}_json.log")
    module = json.loads((out / f"{top}.json").read_text())["modules"][top]
    pins = []
    for instance, cell in module["cells"].items():
        if cell["type"] not in UNITS:
            continue
        for port, direction in cell["port_directions"].items():
            width = len(cell["connections"][port])
            for bit in range(width):
                name = f"{port}[{bit}]" if width > 1 else port
                pins.append((instance, cell["type"], name, direction))
    return pins


def parse_unit(path):
    """Arrival and need per port bit, the cycle limit and the through paths."""
    figures = {"out": {}, "in": {}, "thru": [], "limit": None, "output_max": None, "pairs": {}}
    lines = path.read_text().splitlines()
    if not lines or lines[-1] != "done":
        raise ValueError(f"{path} is incomplete")
    limits = set()
    for line in lines[:-1]:
        fields = line.split()
        if fields[0] == "limit" and len(fields) == 2:
            limits.add(round(float(fields[1]), 1))
        elif fields[0] == "output_max" and len(fields) == 2:
            figures["output_max"] = float(fields[1])
        elif fields[0] == "pair" and len(fields) == 4:
            figures["pairs"][(fields[1], fields[2])] = float(fields[3])
        elif fields[0] == "out" and len(fields) == 4:
            figures["out"][fields[1]] = None if fields[2] == "-" else (float(fields[2]), fields[3])
        elif fields[0] == "in" and len(fields) == 3 and re.fullmatch(NUMBER, fields[2]):
            figures["in"][fields[1]] = None if fields[2] == "INF" else float(fields[2])
        elif fields[0] == "thru" and len(fields) == 4:
            figures["thru"].append((fields[1], fields[2], float(fields[3])))
        else:
            raise ValueError(f"{path}: cannot parse '{line}'")
    if len(limits) != 1:
        raise ValueError(f"{path} gives no single cycle limit: {sorted(limits)}")
    figures["limit"] = limits.pop()
    for port, slack in figures["in"].items():
        if slack is not None:
            figures["in"][port] = figures["limit"] - slack
    return figures


def time_unit(unit, build, libs, folders, out, problems):
    source = netlist(folders, build, unit)
    if source is None:
        problems.append(f"no netlist of {unit}")
        return None

    # reuse a report made by the same script and SDC from a netlist no newer
    report = out / f"{unit}.ports"
    script = out / f"{unit}_ports.tcl"
    digest = hashlib.sha1(SDC.read_bytes()).hexdigest()
    text = f"# constraints {digest}\n" + UNIT_TCL % {"libs": " ".join(libs), "netlist": source,
                                                    "top": unit, "sdc": SDC, "report": report}
    if (not report.is_file() or report.stat().st_mtime < source.stat().st_mtime
            or not script.is_file() or script.read_text() != text):
        print(f"boundary: timing the ports of {unit} ({source})", flush=True)
        script.write_text(text)
        if not run(["sta", "-no_init", "-no_splash", "-exit", str(script)], out / f"{unit}_ports.log"):
            problems.append(f"OpenSTA failed on {unit}, see {out}/{unit}_ports.log")
            return None
    try:
        figures = parse_unit(report)
    except ValueError as error:
        problems.append(str(error))
        return None
    return figures


def expose(top, build, libs, folders, out):
    """Turn the unit pins of the glue netlist into ports."""
    source = netlist(folders, build, f"{top}_glue")
    if source is None:
        return None, f"no glue netlist of {top}"
    exposed = out / f"{top}_glue.v"
    reads = " ".join(f"read_liberty -lib {lib};" for lib in libs)
    script = (f"{reads} read_verilog {out}/{top}_units.v; read_verilog {source}; "
              f"hierarchy -top {top}; expose -evert c:* t:aly_* %i; "
              f"write_verilog -noattr {exposed}")
    if not run(["yosys", "-q", "-p", script], out / f"{top}_glue.log"):
        return None, f"Yosys could not expose the glue of {top}, see {out}/{top}_glue.log"
    return exposed, None


def time_glue(top, exposed, delays, libs, out, round_number):
    """Time the glue with every unit pin given its unit's figure."""
    lines = []
    for name, (kind, value) in sorted(delays.items()):
        command = "set_input_delay" if kind == "arrival" else "set_output_delay"
        lines.append(f"{command} -max {value:.1f} -clock clk [get_ports {{{name}}}]")
    (out / f"{top}_delays.tcl").write_text("\n".join(lines) + "\n")
    script = out / f"{top}_glue.tcl"
    script.write_text(GLUE_TCL % {"libs": " ".join(libs), "netlist": exposed, "top": top, "sdc": SDC,
                                  "delays": out / f"{top}_delays.tcl"})
    print(f"boundary: timing the glue of {top}, round {round_number}", flush=True)
    log = out / f"{top}_glue_sta.log"
    if not run(["sta", "-no_init", "-no_splash", "-exit", str(script)], log):
        raise ValueError(f"OpenSTA failed on the glue of {top}, see {log}")
    wire = None
    ends = {}
    lines = [line for line in log.read_text().splitlines() if re.match(r"(wire|end|done)\b", line)]
    if not lines or lines[-1] != "done":
        raise ValueError(f"{log} is incomplete")
    for line in lines[:-1]:
        fields = line.split()
        if fields[0] == "wire" and len(fields) == 2:
            wire = float(fields[1])
        elif fields[0] == "end" and len(fields) == 5:
            ends[fields[1]] = (float(fields[2]), float(fields[3]), fields[4])
        else:
            raise ValueError(f"{log}: cannot parse '{line}'")
    if wire is None:
        raise ValueError(f"{log} gives no wire allowance")
    return wire, ends


def main():
    if len(sys.argv) < 4 or sys.argv[1] not in TOPS:
        fail_exit("usage: boundary.py large|small <out> <synthesis work folder>...")
    build = sys.argv[1]
    out = Path(sys.argv[2]).resolve()
    folders = [Path(folder).resolve() for folder in sys.argv[3:]]
    out.mkdir(parents=True, exist_ok=True)
    os.environ["TMPDIR"] = "/tmp"
    libs = liberty_files(build)
    top = TOPS[build]
    problems = []

    # unit pins of the top, from the RTL
    print(f"boundary: {build} build, connectivity of {top}", flush=True)
    pins = connectivity(build, top, out)

    # port figures of every unit netlist
    figures = {}
    for unit in UNITS:
        if any(pin[1] == unit for pin in pins):
            figures[unit] = time_unit(unit, build, libs, folders, out, problems)
    limits = {entry["limit"] for entry in figures.values() if entry}
    if len(limits) != 1:
        fail_exit(f"units disagree on the cycle limit: {sorted(limits)}")
    limit = limits.pop()

    # flop-to-port arrivals on unit outputs and needs on unit inputs
    delays = {}
    pin_of = {}
    arcs = []
    for instance, unit, port, direction in pins:
        name = f"{instance}.{port}"
        pin_of[name] = (instance, unit, port)
        entry = figures.get(unit)
        if entry is None or port == "clk" or port.startswith("unit_clk"):
            continue
        table = entry["out"] if direction == "output" else entry["in"]
        if port not in table:
            problems.append(f"{unit} report has no {direction} {port}")
        elif table[port] is not None and direction == "output":
            delays[name] = ("arrival", table[port][0])
        elif table[port] is not None:
            delays[name] = ("need", table[port])
    for instance in sorted({pin[0] for pin in pins}):
        unit = next(pin[1] for pin in pins if pin[0] == instance)
        for start, end, delay in (figures.get(unit) or {"thru": []})["thru"]:
            arcs.append((f"{instance}.{start}", f"{instance}.{end}", delay))

    # An input that reaches only outputs still needs its arrival timed.
    for start, end, delay in arcs:
        delays.setdefault(start, ("need", 0.0))

    # Time the glue, then carry arrivals across the unit paths that no flop
    # cuts and time it again, until no arrival grows.
    exposed, problem = expose(top, build, libs, folders, out)
    if problem:
        problems.append(problem)
    rows = []
    wire = 0.0
    via = {}
    if exposed is not None:
        flop_arrival = {name: value for name, (kind, value) in delays.items() if kind == "arrival"}
        try:
            for round_number in range(1, ROUNDS + 1):
                wire, ends = time_glue(top, exposed, delays, libs, out, round_number)
                grown = False
                for start, end, delay in arcs:
                    if start not in ends:
                        continue
                    arrival = ends[start][1] + delay
                    if arrival > delays.get(end, ("arrival", flop_arrival.get(end, -1.0)))[1] + 0.05:
                        delays[end] = ("arrival", arrival)
                        via[end] = start
                        grown = True
                if not grown:
                    break
            else:
                problems.append(f"arrivals still grow after {ROUNDS} rounds, a loop through units")
        except ValueError as error:
            problems.append(str(error))
            ends = {}

        # total of every path from a driving flop to a receiving flop
        for endpoint, (slack, arrival, startpoint) in ends.items():
            start = delays.get(startpoint)
            if endpoint in delays:
                receiver_ps = delays[endpoint][1]
                receiver = "{0}.{2}".format(*pin_of[endpoint])
            elif endpoint in pin_of:
                continue
            else:
                receiver_ps = limit - slack - arrival
                receiver = f"glue {register(endpoint)}"
            driver_ps = start[1] if start else 0.0
            driver = "{0}.{2}".format(*pin_of[startpoint]) if startpoint in pin_of else f"glue {register(startpoint)}"
            if startpoint in via:
                driver += f" (through from {via[startpoint]})"
            rows.append({"driver": driver, "receiver": receiver, "total": arrival + receiver_ps,
                         "driver_ps": driver_ps, "glue_ps": arrival - driver_ps,
                         "receiver_ps": receiver_ps, "limit": limit - wire})

    if exposed is not None and not rows:
        problems.append(f"no boundary of {top} was timed")

    # outputs over their registered-output budget
    for unit, entry in figures.items():
        if entry is None:
            continue
        for port, value in sorted(entry["out"].items()):
            delay = entry["output_max"]
            for (pattern, direction), value_ps in entry["pairs"].items():
                if direction == "output" and fnmatch.fnmatchcase(port, pattern.replace("[", "[[]")):
                    delay = value_ps
                elif direction == "output" and fnmatch.fnmatchcase(bus(port), pattern):
                    delay = value_ps
            if value and value[0] > limit - delay:
                print(f"boundary: {unit} output {port} is {value[0]:.1f} ps from {value[1]}, "
                      f"over its budget of {limit - delay:.0f} ps")

    # worst boundary of every connection
    connections = {}
    for row in rows:
        key = (bus(row["driver"].split(" (")[0]), bus(row["receiver"]))
        if key not in connections or row["total"] > connections[key]["total"]:
            connections[key] = dict(row, count=connections.get(key, {"count": 0})["count"])
        connections[key]["count"] += 1
    ordered = sorted(connections.values(), key=lambda row: row["total"], reverse=True)
    print(f"boundary: {len(rows)} timed unit pins and glue flops in {len(ordered)} connections, "
          f"limit {limit:.0f} ps less {wire:.0f} ps of wire")
    print(f"{'total':>7} {'driver':>7} {'glue':>6} {'receiver':>8}  worst path of the connection")
    for row in ordered[:int(os.environ.get("ALY_BOUNDARY_ROWS", "30"))]:
        print(f"{row['total']:7.1f} {row['driver_ps']:7.1f} {row['glue_ps']:6.1f} {row['receiver_ps']:8.1f}  "
              f"{row['driver']} -> {row['receiver']} ({row['count']} endpoints)")
    if ordered:
        worst = ordered[0]
        print(f"boundary: worst {worst['driver']} -> {worst['receiver']}, "
              f"{worst['total']:.1f} ps of {worst['limit']:.1f} ps")
    failing = sorted((row for row in rows if row["total"] > row["limit"]),
                     key=lambda row: row["total"], reverse=True)
    for row in failing:
        problems.append(f"{row['driver']} -> {row['receiver']} takes {row['total']:.1f} ps, "
                        f"over {row['limit']:.1f} ps")

    for problem in problems:
        print(f"boundary: FAILED {problem}")
    if problems:
        sys.exit(1)
    print("boundary: every boundary fits the cycle")


if __name__ == "__main__":
    main()
