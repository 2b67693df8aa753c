#!/usr/bin/env python3
# Digest of each unit's elaborated netlist

import hashlib
import json
import os
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def flow_value(build, top, name):
    """Return one variable of the flow configuration for a build and top."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("digest: FAIL, set FLOW_HOME to the flow folder of OpenROAD-flow-scripts")
    command = ["make", "-s", "-f", f"{flow_home}/Makefile", f"DESIGN_CONFIG={ROOT}/syn/config.mk",
               f"ALY_BUILD={build}", f"ALY_TOP={top}", f"print-{name}"]
    with tempfile.TemporaryDirectory() as work:
        text = subprocess.run(command, cwd=work, capture_output=True, text=True, check=True).stdout
    for line in text.splitlines():
        if line.startswith(f"{name}: "):
            return line[len(name) + 2:].split()
    sys.exit(f"digest: FAIL, no {name} from the flow for {build} {top}")


def strip_sources(value):
    """Drop source locations, which move with every edit of a file."""
    if isinstance(value, dict):
        return {key: strip_sources(item) for key, item in value.items() if key != "src"}
    if isinstance(value, list):
        return [strip_sources(item) for item in value]
    return value


def digest(build, top):
    """Elaborate a unit as the synthesis census does and hash the result."""
    sources = flow_value(build, top, "VERILOG_FILES")
    params = flow_value(build, top, "VERILOG_TOP_PARAMS")
    libraries = [lib for lib in flow_value(build, top, "WC_LIB_FILES") if "SEQ" in lib or "fake" in lib]
    args = []
    for name, value in zip(params[0::2], params[1::2]):
        args += ["-G", f"{name}={value}"]
    with tempfile.TemporaryDirectory() as work:
        netlist = Path(work) / "unit.json"
        script = (f"read_liberty -lib {' '.join(libraries)}; read_slang -DALY_ASAP7 -DSYNTHESIS --ignore-assertions --no-implicit-memories "
                  f"--keep-hierarchy --top {top} {' '.join(args)} {' '.join(sources)}; "
                  f"hierarchy -top {top}; proc; opt_clean; wreduce; opt -fast; wreduce; opt_clean; "
                  f"json -o {netlist}")
        result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        if result.returncode != 0 or not netlist.exists():
            sys.exit(f"digest: FAIL, Yosys could not elaborate {top} of the {build} build\n{result.stderr[-2000:]}")
        design = strip_sources(json.loads(netlist.read_text()))
    text = json.dumps(design, sort_keys=True, separators=(",", ":"))
    return hashlib.sha256(text.encode()).hexdigest()[:16]


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: unit_digest.py <large|small> <unit> [unit ...]")
    build = sys.argv[1]
    for top in sys.argv[2:]:
        print(f"digest: {build} {top} {digest(build, top)}", flush=True)


if __name__ == "__main__":
    main()
