#!/usr/bin/env python3
"""Unit stimulus from a top-level VCD, for netlist power simulation."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "netlist"))
from make_tb import ports  # noqa: E402

SCOPE = ("TOP", "aly_top_small", "u_top")

# The small build's K-best array is synthesized as three tops, so its
# dispatcher, its one engine and its collector each replay their own scope.
INSTANCES = {
    "aly_pm": ("u_pm",),
    "aly_cfg": ("u_cfg",),
    "aly_rd": ("u_rd",),
    "aly_qr": ("u_qr",),
    "aly_mmse": ("u_mmse",),
    "aly_lin": ("u_lin",),
    "aly_kb_dispatch": ("u_kb_array", "u_dispatch"),
    "aly_kb": ("u_kb_array", "g_engine[0]", "u_kb"),
    "aly_kb_collect": ("u_kb_array", "u_collect"),
    "aly_llr": ("u_llr",),
    "aly_wr": ("u_wr",),
}
CLOCKS = ("clk", "engine_clk")

# One VCD time step of the testbench is half a 3,000 ps cycle. Data inputs
# change 100 ps after the step, so a clock edge in the same step always
# samples the old value, as in the RTL run.
HALF_PS = 1500
DATA_PS = 100


def read_header(handle):
    scope, found = [], {}
    for line in handle:
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scope.append(words[2])
        elif words[0] == "$upscope":
            scope.pop()
        elif words[0] == "$var":
            width, code, name = int(words[2]), words[3], words[4]
            found.setdefault(code, []).append((tuple(scope), name, width))
        elif words[0] == "$enddefinitions":
            return found
    sys.exit("replay: no $enddefinitions in the trace")


def value_change(line):
    """The bits and code of a value-change line, or None for other lines."""
    if line[0] == "b":
        bits, code = line[1:].split()
        return bits, code
    if line[0] in "01xz":
        return line[0], line[1:].strip()
    return None


def main():
    trace, netlists, work, limit = sys.argv[1:5]
    units = sys.argv[5:]
    limit = int(limit)
    with open(trace) as handle:
        codes = read_header(handle)

        # map trace codes to unit inputs and to the ungated clock
        targets, clock_code, gated = {}, None, {}
        inputs, watched, toggles = {}, {}, {}
        for unit in units:
            netlist = os.path.join(netlists, f"results/asap7/small_{unit}/base/1_2_yosys.v")
            found = ports(netlist, unit)
            inputs[unit] = [(w, n) for d, w, n in found if d == "input"]
            index = {n: i for i, (w, n) in enumerate(inputs[unit])}
            outputs_of = {n: w for d, w, n in found if d == "output"}
            os.makedirs(os.path.join(work, unit), exist_ok=True)

            # the unit's own clock is its engine clock where it has one
            own = "engine_clk" if "engine_clk" in index else "clk"
            scope = SCOPE + INSTANCES[unit]
            traced = set()
            for code, names in codes.items():
                for where, name, width in names:
                    if where == scope and name in index:
                        targets.setdefault(code, []).append((unit, index[name], name == own))
                        traced.add(name)
                    if where == scope and name in outputs_of:
                        watched.setdefault(code, []).append((unit, name, width))
                        traced.add(name)
                    if where == SCOPE + ("u_cfg",) and name == "clk":
                        clock_code = code
            gated[unit] = 0
            toggles[unit] = {n: [0] * w for n, w in outputs_of.items()}
            missing = sorted((set(index) | set(outputs_of)) - traced)
            if missing:
                sys.exit(f"replay: {unit} ports not in the trace: {' '.join(missing)}")
        if clock_code is None:
            sys.exit("replay: the ungated clock (u_cfg.clk) is not in the trace")

        # Stream the changes into one stimulus file per unit. The trace
        # lists the changes of a time step in no fixed order, so the data
        # changes of a step are held back until its clock changes are out.
        # Otherwise a clock edge written after them would sample the new
        # data.
        outputs = {u: open(os.path.join(work, u, "stimulus.txt"), "w") for u in units}
        held = {u: [] for u in units}
        step, cycles, values, last = 0, 0, {}, 0

        def flush():
            for unit, lines in held.items():
                outputs[unit].writelines(lines)
                lines.clear()

        for line in handle:
            if line[0] == "#":
                flush()
                step = int(line[1:])
                continue

            # a limit of 0 takes every cycle of the trace
            if limit and cycles >= limit:
                break
            change = value_change(line)
            if change is None:
                continue
            bits, code = change
            bits = bits.replace("x", "0").replace("z", "0")
            rising = bits == "1" and values.get(code) == "0"

            # count the output toggles of the RTL run, to check the replay
            if code in watched and code in values:
                changed = int(bits, 2) ^ int(values[code], 2)
                while changed:
                    bit = changed.bit_length() - 1
                    changed ^= 1 << bit
                    for unit, name, width in watched[code]:
                        if bit < width:
                            toggles[unit][name][bit] += 1
            values[code] = bits
            if code == clock_code and rising:
                cycles += 1
            for unit, index, own in targets.get(code, ()):
                if inputs[unit][index][1] in CLOCKS:
                    outputs[unit].write(f"{step * HALF_PS} {index} {int(bits, 2):x}\n")
                else:
                    last = step * HALF_PS + DATA_PS
                    held[unit].append(f"{last} {index} {int(bits, 2):x}\n")
                if own and rising:
                    gated[unit] += 1
        flush()

        # Mark the end of the window with an index that no input has, so
        # the simulation runs to it even when the unit's last input change
        # comes earlier. It is never before the last change of any unit.
        for unit, handle_out in outputs.items():
            handle_out.write(f"{max(step * HALF_PS, last)} {len(inputs[unit])} 0\n")
            handle_out.close()

    # output toggles per port bit
    for unit in units:
        with open(os.path.join(work, unit, "rtl_toggles.txt"), "w") as handle:
            for name, counts in toggles[unit].items():
                for bit, count in enumerate(counts):
                    handle.write(f"{name} {bit} {count}\n")

    # gate-open fraction from the edges of each unit's own clock
    with open(os.path.join(work, "gates.txt"), "w") as summary:
        summary.write(f"cycles {cycles}\n")
        for unit in units:
            fraction = gated[unit] / cycles if cycles else 0.0
            summary.write(f"{unit} {gated[unit]} {fraction:.4f}\n")
            print(f"replay: {unit}, clock edges on {gated[unit]} of {cycles} cycles "
                  f"({100 * fraction:.1f}%)")


if __name__ == "__main__":
    main()
