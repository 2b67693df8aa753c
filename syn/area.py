#!/usr/bin/env python3
# Census and generic-gate area of a unit

import hashlib
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def flow_value(build, top, name):
    flow = os.environ.get("FLOW_HOME") or sys.exit("area: set FLOW_HOME to the flow folder of OpenROAD-flow-scripts")
    text = subprocess.run(["make", "-s", "-f", f"{flow}/Makefile", f"DESIGN_CONFIG={ROOT}/syn/config.mk",
                           f"ALY_BUILD={build}", f"ALY_TOP={top}", f"print-{name}"],
                          capture_output=True, text=True, cwd="/tmp").stdout
    match = re.search(rf"^{name}: (.*)$", text, re.M)
    return match.group(1).split() if match else []


def main():
    if len(sys.argv) not in (4, 5) or sys.argv[1] not in ("large", "small") or sys.argv[4:] not in ([], ["generic"]):
        sys.exit("usage: area.py large|small <top> <out> [generic]")
    build, top, out = sys.argv[1], sys.argv[2], Path(sys.argv[3]).resolve()
    generic = len(sys.argv) == 5
    out.mkdir(parents=True, exist_ok=True)

    # take sources, parameters and the flop and macro libraries from the flow
    sources = flow_value(build, top, "VERILOG_FILES")
    params = flow_value(build, top, "VERILOG_TOP_PARAMS")
    libs = [lib for lib in flow_value(build, top, "WC_LIB_FILES") if re.search("SEQ|fake", lib)]
    if not sources or not libs:
        sys.exit(f"area: no sources or libraries from the flow for {build} {top}")
    overrides = " ".join(f"-G {name}={value}" for name, value in zip(params[::2], params[1::2]))

    # Count the coarse cells of the elaborated unit. With -noabc the mapping
    # to generic gates takes minutes where ABC takes hours on the multipliers.
    script = (f"read_liberty -lib {' '.join(libs)}; "
              f"read_slang -DALY_ASAP7 -DSYNTHESIS --ignore-assertions --no-implicit-memories --keep-hierarchy "
              f"--top {top} {overrides} {' '.join(sources)}; hierarchy -top {top}; "
              f"proc; opt_clean; wreduce; opt -fast; wreduce; opt_clean; "
              f"tee -q -o {out}/census.json stat -json -width -top {top}; "
              f"attrmap -remove src; write_json {out}/elaborated.json")
    if generic:
        script += f"; synth -top {top} -noabc; tee -q -o {out}/generic.txt stat -top {top}"
    log = out / ("generic.log" if generic else "census.log")
    with open(log, "w") as handle:
        if subprocess.run(["yosys", "-q", "-p", script], stdout=handle, stderr=subprocess.STDOUT).returncode:
            sys.exit(f"area: Yosys failed on {top}, see {log}")

    # add up multipliers and flop bits over the whole hierarchy
    cells = json.loads((out / "census.json").read_text())["design"]["num_cells_by_type"]
    multipliers = {kind: count for kind, count in cells.items() if kind.startswith("$mul_")}
    flops = sum(count * int(match.group(1)) for kind, count in cells.items()
                for match in [re.match(r"\$\w*dff\w*_(\d+)$", kind)] if match)
    print(f"census: {top}, {sum(multipliers.values())} multipliers, {flops} flop bits")
    for kind, count in sorted(multipliers.items(), key=lambda item: int(item[0].split("_")[1])):
        print(f"  {count} multipliers of {kind.split('_')[1]} output bits")

    # Hash the elaborated unit without source locations, which move with
    # every edit, so you can see which netlists a change leaves valid.
    design = json.loads((out / "elaborated.json").read_text())["modules"]
    text = json.dumps(design, sort_keys=True, separators=(",", ":"))
    print(f"digest: {build} {top} {hashlib.sha256(text.encode()).hexdigest()[:16]}")
    (out / "elaborated.json").unlink()

    # list the generic cells of every instance with its submodules
    if generic:
        text = (out / "generic.txt").read_text()
        if "=== design hierarchy ===" not in text:
            sys.exit(f"area: no design hierarchy in {out}/generic.txt")
        print(text.split("=== design hierarchy ===")[1].strip().split("\n\n")[0])


if __name__ == "__main__":
    main()
