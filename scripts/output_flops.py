#!/usr/bin/env python3
# Registered outputs of the top

import re
import subprocess
import sys

from flow_setup import ROOT, UNITS, setup

GLUE_FLOPS = ["$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
              "$dffsr", "$dffsre"]

# Buffers, inverters and tie cells are not logic. Most ASAP7 flops drive
# only QN, so an inverter follows them.
REPEATERS = "t:BUF* t:INV* t:HB* t:CKINV* t:TIE* %u %u %u %u"

# Ports that interface.rst (Ports) lets pass one gate
# after their flop, with the input that gate may take.
EXEMPT = {
    "s_axil_awready": ("rst_n", "a flop ANDed with the synchronized reset"),
    "s_axil_wready": ("rst_n", "a flop ANDed with the synchronized reset"),
    "s_axil_arready": ("rst_n", "a flop ANDed with the synchronized reset"),
}


def fail_exit(message):
    print(f"outputs: FAIL, {message}")
    sys.exit(2)


def yosys(script, log):
    with open(log, "w") as handle:
        if subprocess.run(["yosys", "-q", "-p", script], stdout=handle, stderr=subprocess.STDOUT).returncode:
            fail_exit(f"Yosys failed, see {log}")


def dump_blocks(path):
    """Split a Yosys dump into one block per port, each with its cells and input ports."""
    blocks = {}
    port = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[:1] == ["port"] and len(fields) == 2:
            port = fields[1]
            blocks[port] = {"cells": [], "inputs": []}
        elif port and fields[:1] == ["cell"] and len(fields) == 3:
            blocks[port]["cells"].append(fields[1].lstrip("\\"))
        elif port and fields[:1] == ["wire"] and "input" in fields[1:-1]:
            blocks[port]["inputs"].append(fields[-1].lstrip("\\"))
    return blocks


def cone_script(module, ports, stops, out):
    """Dump the logic between each port and the flops that drive it."""
    lines = []
    for port in ports:
        lines.append(f"tee -q -a {out} log port {port}")
        lines.append(f"tee -q -a {out} dump {module}/o:{port} %ci*:-{','.join(stops)} {REPEATERS} %d")
    return "; ".join(lines)


def main():
    build, out, folders, top, libs = setup("output_flops.py", fail_exit)

    # read the flop cells of the slow-corner libraries
    cells = subprocess.run(f"zcat -f {' '.join(libs)} | sed -n 's/^ *cell *( *\"\\?\\([A-Za-z0-9_]*\\).*/\\1/p'",
                           shell=True, capture_output=True, text=True).stdout.split()
    flops = sorted({cell for cell in cells if re.match(r"(DFF|ASYNC_DFF|SDF)", cell)})
    if not flops:
        fail_exit("no flop cells in the slow-corner libraries")
    reads = " ".join(f"read_liberty -lib {lib};" for lib in libs)

    # find the outputs of the top and any glue logic between them and the units
    print(f"outputs: {build} build, glue of {top}", flush=True)
    listed = []
    for line in (ROOT / "rtl" / f"{build}.f").read_text().splitlines():
        if line.startswith("-f "):
            listed += [str(ROOT / name) for name in (ROOT / line[3:]).read_text().split()]
        elif line.strip():
            listed.append(str(ROOT / line.strip()))
    boxes = " ".join(f"--blackboxed-module {unit}" for unit in UNITS)
    glue = out / f"{top}_glue.txt"
    ports_file = out / f"{top}_ports.txt"
    glue.unlink(missing_ok=True)
    yosys(f"read_slang -DSYNTHESIS --ignore-assertions --no-implicit-memories --top {top} {boxes} "
          f"{' '.join(listed)}; hierarchy -top {top}; proc; flatten; opt_clean; "
          f"tee -q -o {ports_file} select -list {top}/o:*; "
          + cone_script(top, ["*"], UNITS + GLUE_FLOPS, glue), out / f"{top}_glue.log")
    ports = sorted(line.split("/", 1)[1] for line in ports_file.read_text().split() if "/" in line)
    if not ports:
        fail_exit(f"no output ports of {top}")
    glue_cells = dump_blocks(glue).get("*") or fail_exit(f"no glue section in {glue}")
    problems = [f"glue logic {cell} drives an output of {top}" for cell in glue_cells["cells"]]
    problems += [f"input {port} of {top} reaches an output without a flop" for port in glue_cells["inputs"]]

    # trace the outputs of each unit netlist that are outputs of the top
    owner = {}
    for unit in UNITS:
        found = [folder / "results" / "asap7" / f"{build}_{unit}" / "base" / "1_2_yosys.v" for folder in folders]
        found = [path for path in found if path.is_file()]
        if not found:
            continue
        netlist = found[-1]
        module = re.search(rf"^module {unit}\(.*?^endmodule", netlist.read_text(), re.M | re.S)
        if not module:
            fail_exit(f"no module {unit} in {netlist}")
        declared = re.findall(r"^\s*output\s+(?:\[[^]]*\]\s*)?(\w+);", module.group(0), re.M)
        mine = [port for port in ports if port in declared]
        if not mine:
            continue
        print(f"outputs: {unit}, {len(mine)} ports, netlist {netlist}", flush=True)
        report = out / f"{unit}.txt"
        report.unlink(missing_ok=True)
        yosys(f"{reads} read_verilog {netlist}; hierarchy -top {unit}; setattr -mod -unset keep_hierarchy; flatten; "
              + cone_script(unit, mine, flops, report), out / f"{unit}.log")
        blocks = dump_blocks(report)
        for port in mine:
            if port not in blocks:
                fail_exit(f"no section of {port} in {report}")
            owner[port] = unit
            logic, inputs = blocks[port]["cells"], blocks[port]["inputs"]
            allowed, reason = EXEMPT.get(port, (None, None))
            if not logic and not inputs:
                continue
            if allowed and inputs == [allowed] and len(logic) == 1:
                print(f"outputs: {unit} {port} exempt, {reason} ({logic[0]})")
                continue
            names = ", ".join(sorted(set(logic)))
            problems.append(f"{unit} {port} passes {len(logic)} cells after its last flop ({names})"
                            + (f" and takes input {', '.join(inputs)}" if inputs else ""))

    # check that every output of the top was traced
    for port in ports:
        if port not in owner:
            problems.append(f"{port} is driven by no unit netlist given")
    for problem in problems:
        print(f"outputs: FAILED {problem}")
    if problems:
        sys.exit(1)
    print(f"outputs: all {len(ports)} output ports of {top} come from flops")


if __name__ == "__main__":
    main()
