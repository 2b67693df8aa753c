#!/usr/bin/env python3
"""Prove from reset that named signals of a module equal those of its mutant.

eqy proves partitions from any state, so a partition that differs only in
states that reset cannot reach fails there. This script builds a miter of
the module and its mutant in which only the named signals are compared,
holds rst_n low in the first step, and runs SymbiYosys with abc pdr for an
unbounded proof. Constant x bits become zero in both copies alike.
"""
import json
import os
import subprocess
import sys


def main():
    args = sys.argv[1:]
    any_state = "--any-state" in args
    args = [arg for arg in args if arg != "--any-state"]
    if len(args) < 5:
        print("usage: reset_miter.py [--any-state] WORK TOP GOLD_FILES GATE_FILES SIGNAL...")
        print("GATE_FILES hold the mutant as module TOP_gate; --any-state drops the reset")
        return 2
    work, top, gold, gate = args[:4]
    signals = args[4:]
    os.makedirs(work, exist_ok=True)

    # build the miter of the compared signals only
    expose = " ".join(f"{{module}}/w:{s}" for s in signals)
    script = [
        f"read_slang {gold} {gate} --top {top} --top {top}_gate",
        f"rename {top} gold",
        f"rename {top}_gate gate",
        "proc",
        "memory_map",
        "opt_clean",
        "delete -output gold gate",
        "expose " + expose.format(module="gold"),
        "expose " + expose.format(module="gate"),
        "miter -equiv -flatten -make_assert gold gate miter",
        "hierarchy -top miter",
        "opt_clean",
        "write_rtlil miter.il",
        "write_json miter.json",
    ]
    with open(os.path.join(work, "miter.ys"), "w") as f:
        f.write("\n".join(script) + "\n")
    print(f"reset miter: building the miter of {', '.join(signals)}", flush=True)
    result = subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=work)
    if result.returncode:
        print("reset miter: yosys failed, see miter.log")
        return 1

    # drive every input freely, with rst_n low in the first step
    ports = json.load(open(os.path.join(work, "miter.json")))["modules"]["miter"]["ports"]
    lines = ["module top (input clk);", "  reg started = 1'b0;",
             "  always @(posedge clk) started <= 1'b1;"]
    connections = []
    for name, port in ports.items():
        if port["direction"] != "input":
            continue
        width = len(port["bits"])
        if name == "in_clk":
            connections.append(f".{name}(clk)")
            continue
        lines.append(f"  (* anyseq *) wire [{width - 1}:0] {name};")
        connections.append(f".{name}({name})")
    if "in_rst_n" not in ports:
        print("reset miter: the module has no rst_n input")
        return 1
    if not any_state:
        lines.append("  always @* if (!started) assume (!in_rst_n);")
    lines.append("  wire trigger;")
    lines.append("  miter u_miter (" + ", ".join(connections) + ", .trigger(trigger));")
    lines.append("endmodule")
    with open(os.path.join(work, "wrapper.sv"), "w") as f:
        f.write("\n".join(lines) + "\n")

    sby = """[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il
read_verilog -formal wrapper.sv
prep -top top
async2sync
dffunmap
setundef -zero -undriven

[files]
miter.il
wrapper.sv
"""
    with open(os.path.join(work, "reset.sby"), "w") as f:
        f.write(sby)
    print("reset miter: running SymbiYosys (abc pdr)", flush=True)
    result = subprocess.run(["sby", "-f", "reset.sby"], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "sby.log"), "w") as f:
        f.write(result.stdout)
    status = open(os.path.join(work, "reset", "status")).read().split()[0] \
        if os.path.exists(os.path.join(work, "reset", "status")) else "ERROR"
    print(f"reset miter: {status}")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
