#!/usr/bin/env python3
"""Prove from reset that a module and its mutant drive the same outputs.

Usage: scope_miter.py [--any-state] WORK CONFIG

The mutated file sits below the module named as scope in CONFIG, a JSON
file with the keys scope, gold (source files), gate (the same list with
the mutant in place of its file), compare (output ports, every output
when empty), cut (wires made free inputs shared by both copies), keep
(internal wires exposed for the assumptions), aux (optional lines placed
in the wrapper as they are, such as a register that an assumption reads),
assume (assumption lines for the wrapper, in which a wire w of the scope
reads as gold_w and an input i as in_i) and reader (optional, a flop and
the one wire that may read it). Cut wires are driven by new inputs, so the two copies see the same free values and
whatever drove the wires is dropped. rst_n is held low in the first step.
The exit code is 0 for a proof, 1 for a counterexample and 3 when the proof
did not finish or could not run.
"""
import json
import os
import subprocess
import sys

import miter_common


def side_script(name, sources, config):
    scope = config["scope"]
    lines = [
        f"read_slang {' '.join(sources)} --top {scope}",
        f"hierarchy -top {scope}",
        "proc",
        "opt_clean",
    ]
    if config["cut"]:
        lines.append("expose -input " + " ".join(f"w:{wire}" for wire in config["cut"]))
    lines += [
        "opt_clean",
        "memory -nomap",
        "memory_map",
        "opt_clean",
    ]
    if config["compare"]:
        lines.append(f"delete -output {scope}")
    ports = config["compare"] + config["keep"]
    if ports:
        lines.append("expose " + " ".join(f"w:{port}" for port in ports))
    lines += [f"rename {scope} {name}", "opt_clean"]
    return lines


def check_reader(work, config):
    """Check in the gold netlist that the flop reaches only itself and the
    named wire, through logic without flops."""
    flop, target = config["reader"]
    script = [f"read_slang {' '.join(config['gold'])} --top {config['scope']}",
              f"hierarchy -top {config['scope']}", "proc", "opt_clean",
              "write_json reader.json"]
    with open(os.path.join(work, "reader.ys"), "w") as f:
        f.write("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", "reader.log", "reader.ys"], cwd=work)
    if result.returncode:
        return "yosys failed, see reader.log"
    module = json.load(open(os.path.join(work, "reader.json")))["modules"][config["scope"]]
    nets = module["netnames"]
    if flop not in nets or target not in nets:
        return f"{flop} or {target} not found"
    start = set(nets[flop]["bits"])
    stop = set(nets[target]["bits"])
    outputs = {bit for port in module["ports"].values() if port["direction"] == "output"
               for bit in port["bits"]}

    # follow every reader forward until it ends in the flop itself or the target
    seen = set(start)
    queue = list(start)
    while queue:
        bit = queue.pop()
        if bit in stop:
            continue
        if bit in outputs:
            return f"{flop} reaches an output of {config['scope']}"
        for name, cell in module["cells"].items():
            directions = cell["port_directions"]
            if not any(directions[port] == "input" and bit in bits
                       for port, bits in cell["connections"].items()):
                continue
            driven = [b for port, bits in cell["connections"].items()
                      if directions[port] == "output" for b in bits]
            if not cell["type"].startswith("$") or cell["type"].startswith("$mem"):
                return f"{flop} reaches the cell {name}"
            if "Q" in cell["connections"]:
                if set(driven) <= start:
                    continue
                return f"{flop} reaches the flop {name}"
            for b in driven:
                if b not in seen:
                    seen.add(b)
                    queue.append(b)
    return ""


def main():
    args = sys.argv[1:]
    any_state = "--any-state" in args
    args = [arg for arg in args if arg != "--any-state"]
    if len(args) != 2:
        print(__doc__.strip().splitlines()[2])
        return 2
    work, config_file = args
    config = json.load(open(config_file))
    os.makedirs(work, exist_ok=True)

    # check that the compared wire is the only reader of the named flop
    if config.get("reader"):
        problem = check_reader(work, config)
        if problem:
            print(f"scope miter: reader check failed: {problem}")
            return 3
        print(f"scope miter: {config['reader'][1]} is the only reader of {config['reader'][0]}",
              flush=True)

    # build each copy on its own, then the miter of the compared ports
    script = side_script("gold", config["gold"], config)
    script += ["design -stash gold_side"]
    script += side_script("gate", config["gate"], config)
    script += [
        "design -copy-from gold_side -as gold gold",
        "miter -equiv -flatten -make_outputs -make_assert gold gate miter",
        "hierarchy -top miter",
        "opt -fast",
        "opt_clean",
        "write_rtlil miter.il",
        "write_json miter.json",
        "stat",
    ]
    with open(os.path.join(work, "miter.ys"), "w") as f:
        f.write("\n".join(script) + "\n")
    compared = ", ".join(config["compare"]) or "every output"
    print(f"scope miter: building the miter of {config['scope']} on {compared}", flush=True)
    result = subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=work)
    if result.returncode:
        print("scope miter: yosys failed, see miter.log")
        return 3

    # drive every input freely, with rst_n low in the first step
    if not miter_common.write_wrapper(work, any_state, config.get("aux", []), config["assume"]):
        print("scope miter: the module has no rst_n input")
        return 3

    print("scope miter: running SymbiYosys (abc pdr)", flush=True)
    status = miter_common.run_sby(work, "scope", split=True)
    print(f"scope miter: {status}")
    return {"PASS": 0, "FAIL": 1}.get(status, 3)


if __name__ == "__main__":
    sys.exit(main())
