"""Wrapper and SymbiYosys run shared by the mutant proof miters.

Both take the miter that Yosys wrote to miter.il and miter.json in the work
folder. The wrapper drives every input freely and holds rst_n low in the
first step unless any_state is set.
"""
import json
import os
import subprocess

SBY = """[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il
read_verilog -formal wrapper.sv
prep -top top
async2sync
dffunmap
{split}setundef -zero -undriven

[files]
miter.il
wrapper.sv
"""

SPLIT = """splitcells
splitnets -driver
opt_clean
"""


def write_wrapper(work, any_state, aux=(), assume=()):
    """Write wrapper.sv around the miter; False when the miter has no rst_n."""
    ports = json.load(open(os.path.join(work, "miter.json")))["modules"]["miter"]["ports"]
    if "in_rst_n" not in ports:
        return False
    lines = ["module top (input clk);", "  reg started = 1'b0;",
             "  always @(posedge clk) started <= 1'b1;"]
    connections = []
    for name, port in ports.items():
        width = len(port["bits"])
        if port["direction"] == "input":
            if name == "in_clk":
                connections.append(f".{name}(clk)")
                continue
            lines.append(f"  (* anyseq *) wire [{width - 1}:0] {name};")
        elif name.startswith("gold_"):
            lines.append(f"  wire [{width - 1}:0] {name};")
        else:
            continue
        connections.append(f".{name}({name})")
    if not any_state:
        lines.append("  always @* if (!started) assume (!in_rst_n);")
    for line in aux:
        lines.append(f"  {line}")
    for assumption in assume:
        lines.append(f"  always @* {assumption}")
    lines.append("  wire trigger;")
    lines.append("  miter u_miter (" + ", ".join(connections) + ", .trigger(trigger));")
    lines.append("endmodule")
    with open(os.path.join(work, "wrapper.sv"), "w") as f:
        f.write("\n".join(lines) + "\n")
    return True


def run_sby(work, name, split=False):
    """Prove the wrapped miter with abc pdr as NAME.sby; return PASS, FAIL or ERROR."""
    with open(os.path.join(work, f"{name}.sby"), "w") as f:
        f.write(SBY.format(split=SPLIT if split else ""))
    result = subprocess.run(["sby", "-f", f"{name}.sby"], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "sby.log"), "w") as f:
        f.write(result.stdout)
    status_file = os.path.join(work, name, "status")
    if not os.path.exists(status_file):
        return "ERROR"
    return open(status_file).read().split()[0]
