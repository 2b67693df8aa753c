#!/usr/bin/env python3
# Unit boundary timing

import re
import subprocess
import sys

from flow_setup import ROOT, UNITS, setup


GLUE_TCL = """
foreach lib {%(libs)s} { read_liberty $lib }
read_verilog %(netlist)s
link_design %(top)s

# Clock every unit from the root clock net. The gated clocks leave aly_pm
# through a clock-gate arc, which OpenSTA does not propagate a clock
# through, and the SDC has their trees balanced with the root clock when
# aly_top is built, so the units see the same edge with the same
# uncertainty.
foreach cell [get_cells -filter "ref_name == aly_pm" *] {
  foreach pin [get_pins -quiet [get_full_name $cell]/unit_clk*] {
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
      disconnect_pin [get_full_name $net] $load
      connect_pin clk $load
    }
  }
}
read_sdc %(sdc)s
set sta_recovery_removal_checks_enabled 0

# Leave the paths through the rst_n pins of the units to the unit checks,
# which give the reset tree its budget. The tree is built at placement, and
# until then one gate drives the reset pins of every unit.
set_false_path -through [get_pins */rst_n]

# Time the ports of the top apart, because their delays hold the wire.
group_path -name top_inputs -from $timed_inputs
group_path -name top_outputs -to $timed_outputs

set report [open %(report)s w]
puts $report "section checks"
close $report
check_setup -verbose -no_clock -multiple_clock -loops -generated_clocks >> %(report)s
set report [open %(report)s a]

# An endpoint that no timed path reaches must be driven by a constant, so
# every startpoint in its fanin is an output without timing arcs, such as a
# tie cell or a unit output that its model has as a constant.
puts $report "section unconstrained"
with_output_to_variable text { check_setup -verbose -unconstrained_endpoints }
foreach line [split $text "\n"] {
  if {[regexp {^  (\S+)$} $line -> name]} {
    set pin [get_pins -quiet $name]
    if {$pin eq ""} {
      set pin [get_ports $name]
    }
    set kind constant
    foreach source [get_fanin -to $pin -flat -startpoints_only] {
      if {[get_property $source direction] ne "output" || [llength [get_timing_edges -to $source]] > 0} {
        set kind unclocked
      }
    }
    puts $report "$kind $name"
  }
}

# Every other path crosses a unit boundary or stays in the glue, which has
# no wires yet, so it keeps the wire allowance of the SDC as slack.
puts $report "section groups"
set groups {top_inputs top_outputs}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
foreach group $groups {
  set limit [expr {[string match top_* $group] ? 0 : $wire_max}]
  set paths [find_timing_paths -path_delay max -path_group $group -group_path_count 1000000 \\
    -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
  set failing 0
  foreach path $paths {
    if {[get_property $path slack] < $limit} {
      incr failing
    }
  }
  set worst [expr {[llength $paths] ? [format %%.1f [get_property [lindex $paths 0] slack]] : "none"}]
  puts $report "group $group limit $limit worst $worst endpoints [llength $paths] failing $failing"

  # list the worst path into every port or register of a receiving instance
  set seen [dict create]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    regsub {\\[[0-9]+\\]$} $end {} bus
    if {![dict exists $seen $bus]} {
      dict set seen $bus 1
      puts $report [format "path %%.1f %%s %%s" [get_property $path slack] \\
        [get_full_name [get_property $path startpoint]] $end]
    }
  }
}
puts $report "end"
close $report
report_checks -path_delay max -group_path_count 1 -format full -digits 1
"""


def fail_exit(message):
    print(f"boundary: FAILED {message}")
    sys.exit(2)


def newest(folders, path):
    found = [folder / path for folder in folders if (folder / path).is_file()]
    return found[-1] if found else None


def main():
    build, out, folders, top, libs = setup("boundary.py", fail_exit)

    # find the glue netlist and the unit models
    glue = newest(folders, f"results/asap7/{build}_{top}_glue/base/1_2_yosys.v")
    if glue is None:
        fail_exit(f"no glue netlist of {top}")
    used = sorted({unit for unit in re.findall(r"^\s*(aly_\w+) ", glue.read_text(), re.M) if unit in UNITS})
    models = [newest(folders, f"models/{unit}.lib") for unit in used]
    missing = [unit for unit, model in zip(used, models) if model is None]
    if missing or not used:
        fail_exit(f"no timing model of {', '.join(missing) or 'any unit'}")
    print(f"boundary: {build} build, glue {glue}, models of {', '.join(used)}", flush=True)

    # Drop the parameters of the unit instances, which the Verilog reader of
    # OpenSTA does not take. Each model holds the unit as built.
    netlist = out / f"{top}_glue.v"
    lines = []
    unit = None
    for line in glue.read_text().splitlines():
        header = re.fullmatch(r"(\s*)(aly_\w+) #\(", line)
        close = re.fullmatch(r"\s*\) (.*)", line) if unit else None
        if header and header.group(2) in UNITS:
            unit = header.group(1) + header.group(2)
        elif close:
            lines.append(f"{unit} {close.group(1)}")
            unit = None
        elif unit is None:
            lines.append(line)
    netlist.write_text("\n".join(lines) + "\n")

    # time the glue with the models linked in
    report = out / "boundary.txt"
    report.unlink(missing_ok=True)
    script = out / "boundary.tcl"
    script.write_text(GLUE_TCL % {"libs": " ".join(libs + [str(model) for model in models]),
                                  "netlist": netlist, "top": top, "sdc": ROOT / "syn" / "constraint.sdc",
                                  "report": report})
    log = out / "boundary.log"
    with open(log, "w") as handle:
        if subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(script)],
                          stdout=handle, stderr=subprocess.STDOUT).returncode:
            fail_exit(f"OpenSTA failed, see {log}")

    # read the report, where any line out of place fails the check
    problems = []
    sections = []
    groups = 0
    constants = 0
    unclocked = {}
    limit = None
    lines = report.read_text().splitlines() if report.is_file() else []
    for line in lines:
        fields = line.split()
        if fields[:1] == ["section"] and len(fields) == 2:
            sections.append(fields[1])
        elif sections == ["checks"]:
            if line.strip():
                problems.append(f"check_setup: {line.strip()}")
        elif sections[-1:] == ["unconstrained"] and fields[:1] in (["constant"], ["unclocked"]) and len(fields) == 2:
            constants += fields[0] == "constant"
            if fields[0] == "unclocked":
                bus = re.sub(r"\[[0-9]+\]$", "", fields[1])
                unclocked[bus] = unclocked.get(bus, 0) + 1
        elif (fields[:1] == ["group"] and len(fields) == 10 and sections[-1:] == ["groups"]
              and re.fullmatch(r"-?[0-9.]+|none", fields[5])):
            groups += 1
            limit = float(fields[3])
            print(f"boundary: {line}")
            if fields[5] == "none":
                problems.append(f"path group {fields[1]} has no path")
            if fields[9] != "0":
                problems.append(f"{fields[9]} endpoints of group {fields[1]} have less than {limit:.0f} ps of slack")
        elif fields[:1] == ["path"] and len(fields) == 4 and groups and re.fullmatch(r"-?[0-9.]+", fields[1]):
            if float(fields[1]) < limit:
                print(f"boundary: slack {fields[1]} ps from {fields[2]} to {fields[3]}")
        elif fields == ["end"]:
            sections.append("end")
        else:
            problems.append(f"cannot parse '{line}' in {report}")
    if sections != ["checks", "unconstrained", "groups", "end"]:
        problems.append(f"{report} holds sections {sections}, not checks, unconstrained, groups and end")
    print(f"boundary: {constants} endpoints driven by constants are not timed")
    problems += [f"no timed path reaches {count} bits of {bus}, which no constant drives"
                 for bus, count in unclocked.items()]
    if not groups:
        problems.append("no path group was timed")

    for problem in problems:
        print(f"boundary: FAILED {problem}")
    if problems:
        sys.exit(1)
    print(f"boundary: every boundary of {top} meets the cycle, worst paths in {log}")


if __name__ == "__main__":
    main()
