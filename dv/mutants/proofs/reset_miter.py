#!/usr/bin/env python3
"""Prove from reset that named signals of a module equal those of its mutant.

eqy proves partitions from any state, so a partition that differs only in
states that reset cannot reach fails there. This script builds a miter of
the module and its mutant in which only the named signals are compared,
holds rst_n low in the first step, and runs SymbiYosys with abc pdr for an
unbounded proof. Constant x bits become zero in both copies alike.
"""
import os
import subprocess
import sys

import miter_common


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
    if not miter_common.write_wrapper(work, any_state):
        print("reset miter: the module has no rst_n input")
        return 1

    print("reset miter: running SymbiYosys (abc pdr)", flush=True)
    status = miter_common.run_sby(work, "reset")
    print(f"reset miter: {status}")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
