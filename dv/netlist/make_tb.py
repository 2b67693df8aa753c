#!/usr/bin/env python3
"""Reset testbench for a synthesized unit netlist."""

import re
import sys

CONTROL = re.compile(
    r"(valid|ready|busy|wake|abort|abort_done|gate_open|gate_en|enable|quiesce|load_high"
    r"|engines_active|ctx_busy|_clk)$|^irq_"
)
RESET_CYCLES = 4
CHECK_CYCLES = 8


def ports(netlist, top):
    text = open(netlist).read()
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\(.*?^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"make_tb: module {top} not found in {netlist}")
    found = []
    for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+?)\s*;", match.group(0), re.M
    ):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        found.append((direction, width, name))
    return found


def main():
    netlist, top, output, mode = sys.argv[1:5]
    found = ports(netlist, top)
    inputs = [(w, n) for d, w, n in found if d == "input" and n not in ("clk", "rst_n")]
    controls = [(w, n) for d, w, n in found if d == "output" and CONTROL.search(n)]
    data = [(w, n) for d, w, n in found if d == "output" and not CONTROL.search(n)]
    if not controls:
        sys.exit(f"make_tb: {top} has no control outputs to check")

    lines = ["`timescale 1ns / 1ps", "", "module tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b1;"]
    lines += [f"  reg [{w - 1}:0] {n} = '0;" for w, n in inputs]
    lines += [f"  wire [{w - 1}:0] {n};" for d, w, n in found if d == "output"]
    lines += ["  integer cycle;", "  integer unknown = 0;", ""]

    lines += ["  // unit under test, state starts X", f"  {top} dut ("]
    lines += [",\n".join(f"      .{n}({n})" for d, w, n in found)]
    lines += ["  );", "", "  always #1.5 clk = ~clk;", ""]

    lines += ["  // count control outputs that are not 0 or 1", "  task check_controls;", "    begin"]
    for w, n in controls:
        lines += [
            f"      if (^{n} === 1'bx) begin",
            f'        $display("netlist: cycle %0d {n} = %b", cycle, {n});',
            "        unknown = unknown + 1;",
            "      end",
        ]
    lines += ["    end", "  endtask", ""]

    # Data outputs are not judged, but the unknown ones are listed at the end.
    lines += ["  // list data outputs still unknown", "  task list_data;", "    begin"]
    for w, n in data:
        lines += [f'      if (^{n} === 1\'bx) $display("netlist: data output {n} unknown after reset");']
    lines += ["    end", "  endtask", ""]

    # A reset of "none" leaves rst_n high, to show that the check finds X.
    pulse = "rst_n = 1'b0;" if mode == "reset" else "rst_n = 1'b1;"
    lines += [
        "  initial begin",
        f'    $display("netlist: {top}, {len(controls)} control outputs, reset {mode}");',
        "    #0.5;",
        f"    {pulse}",
        f"    repeat ({RESET_CYCLES}) @(posedge clk);",
        "    #0.5 rst_n = 1'b1;",
        f"    for (cycle = 1; cycle <= {CHECK_CYCLES}; cycle = cycle + 1) begin",
        "      @(posedge clk);",
        "      #1.0 check_controls;",
        "    end",
        "    list_data;",
        "    if (unknown == 0) $display(\"netlist: PASS, every control output known after reset\");",
        "    else $display(\"netlist: FAIL, %0d unknown control output samples\", unknown);",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    with open(output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"make_tb: {top}, {len(inputs)} inputs, {len(controls)} control outputs checked:")
    print("  " + " ".join(n for w, n in controls))


if __name__ == "__main__":
    main()
