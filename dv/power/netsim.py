#!/usr/bin/env python3
"""Gate-level replay model and pin activity of a unit netlist."""

import gzip
import json
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "netlist"))
from make_tb import ports  # noqa: E402

SAIF_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_$\[\].]*$")
KIND = {"comb": 0, "ff": 1, "latch": 2, "icg": 3, "regfile": 4, "ram": 5}


# Liberty functions


def tokens(text):
    return re.findall(r"[A-Za-z_][A-Za-z0-9_]*|[01]|[()!'*&+|^]", text)


def parse_function(text):
    """Parse a Liberty function into a callable over a dict of pin values."""
    items = tokens(text)
    position = [0]

    def peek():
        return items[position[0]] if position[0] < len(items) else None

    def take():
        position[0] += 1
        return items[position[0] - 1]

    def primary():
        token = take()
        if token == "(":
            inner = either()
            if take() != ")":
                raise ValueError(f"unbalanced function {text}")
            node = inner
        elif token == "!":
            operand = primary()
            node = lambda env: 1 - operand(env)  # noqa: E731
        elif token in ("0", "1"):
            node = (lambda value: lambda env: value)(int(token))
        elif re.match(r"[A-Za-z_]", token):
            node = (lambda name: lambda env: env[name])(token)
        else:
            raise ValueError(f"unexpected {token} in function {text}")
        while peek() == "'":
            take()
            node = (lambda operand: lambda env: 1 - operand(env))(node)
        return node

    # inversion first, then XOR, then AND, then OR
    def xor():
        node = primary()
        while peek() == "^":
            take()
            right = primary()
            node = (lambda a, b: lambda env: a(env) ^ b(env))(node, right)
        return node

    def both():
        node = xor()
        while peek() in ("*", "&") or (peek() not in (None, ")", "+", "|", "^", "'")):
            if peek() in ("*", "&"):
                take()
            right = xor()
            node = (lambda a, b: lambda env: a(env) & b(env))(node, right)
        return node

    def either():
        node = both()
        while peek() in ("+", "|"):
            take()
            right = both()
            node = (lambda a, b: lambda env: a(env) | b(env))(node, right)
        return node

    node = either()
    if peek() is not None:
        raise ValueError(f"trailing {peek()} in function {text}")
    return node


BRACE = re.compile(r"[{}]")


def group_end(text, start):
    depth = 0
    for match in BRACE.finditer(text, start):
        depth += 1 if match.group() == "{" else -1
        if depth == 0:
            return match.start()
    raise ValueError("unbalanced Liberty group")


def top_level(body):
    """The text of a group without its nested groups."""
    out, depth, last = [], 0, 0
    for match in BRACE.finditer(body):
        if depth == 0:
            out.append(body[last:match.start()])
        depth += 1 if match.group() == "{" else -1
        last = match.end()
    if depth == 0:
        out.append(body[last:])
    return "".join(out)


def read_cells(libraries, wanted):
    """Pins, functions and state groups of the wanted Liberty cells."""
    found = {}
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rt") as handle:
            text = handle.read()
        for match in re.finditer(r"\bcell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{", text):
            name = match.group(1)
            if name not in wanted or name in found:
                continue
            end = group_end(text, match.end() - 1)
            body = text[match.end():end]
            cell = {"inputs": [], "outputs": {}, "ff": None, "latch": None,
                    "icg": "clock_gating_integrated_cell" in top_level(body)}
            for pin in re.finditer(r"\bpin\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{", body):
                pin_end = group_end(body, pin.end() - 1)
                attributes = top_level(body[pin.end():pin_end])
                direction = re.search(r"\bdirection\s*:\s*(\w+)", attributes)
                function = re.search(r"(?<![\w_])function\s*:\s*\"([^\"]*)\"", attributes)
                if not direction:
                    continue
                if direction.group(1) == "input":
                    cell["inputs"].append(pin.group(1))
                elif direction.group(1) == "output":
                    cell["outputs"][pin.group(1)] = function.group(1) if function else None
            for kind in ("ff", "latch"):
                group = re.search(kind + r"\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)\s*\{([^}]*)\}", top_level_keep(body, kind))
                if group:
                    fields = dict(re.findall(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", group.group(3)))
                    cell[kind] = (group.group(1), group.group(2), fields)
            found[name] = cell
    return found


def top_level_keep(body, kind):
    """The cell text with its ff or latch group kept and other groups dropped."""
    match = re.search(r"\b" + kind + r"\s*\(\s*\w+\s*,\s*\w+\s*\)\s*\{", body)
    if not match:
        return ""
    end = group_end(body, match.end() - 1)
    return body[match.start():end + 1]


def table(function, inputs, extra=()):
    names = list(inputs) + list(extra)
    bits = 0
    for index in range(1 << len(names)):
        env = {name: (index >> position) & 1 for position, name in enumerate(names)}
        bits |= function(env) << index
    return format(bits, "x")


def describe(name, cell):
    """One type line of the model file."""
    inputs = cell["inputs"]
    outputs = list(cell["outputs"])
    head = [name, str(len(inputs)), str(len(outputs))]
    if cell["icg"]:
        if inputs != ["CLK", "ENA", "SE"] or outputs != ["GCLK"]:
            sys.exit(f"netsim: clock gate {name} has pins {inputs} {outputs}")
        return [str(KIND["icg"])] + head, inputs, outputs
    if cell["ff"] or cell["latch"]:
        kind = "ff" if cell["ff"] else "latch"
        state, inverse, fields = cell[kind]
        env_state = lambda f: lambda env: f(dict(env, **{inverse: 1 - env[state]}))  # noqa: E731
        out = [table(env_state(parse_function(cell["outputs"][o])), inputs, (state,)) for o in outputs]
        if kind == "ff":
            clock = parse_function(fields["clocked_on"])
            clock_pins = [p for p in inputs if re.search(r"\b" + p + r"\b", fields["clocked_on"])]
            async_pins = [p for p in inputs
                          if any(re.search(r"\b" + p + r"\b", fields.get(f, "")) for f in ("clear", "preset"))]
            never = lambda env: 0  # noqa: E731
            clear = parse_function(fields["clear"]) if "clear" in fields else never
            preset = parse_function(fields["preset"]) if "preset" in fields else never
            both = 1 if fields.get("clear_preset_var1", "L") == "H" else 0
            mask_clock = sum(1 << inputs.index(p) for p in clock_pins)
            mask_async = sum(1 << inputs.index(p) for p in async_pins)
            return ([str(KIND["ff"])] + head + [str(mask_clock), str(mask_async), str(both),
                    table(clock, inputs), table(parse_function(fields["next_state"]), inputs),
                    table(clear, inputs), table(preset, inputs)] + out), inputs, outputs
        enable = parse_function(fields["enable"])
        data = parse_function(fields["data_in"])
        return ([str(KIND["latch"])] + head + [table(enable, inputs), table(data, inputs)] + out), inputs, outputs
    for output in outputs:
        if cell["outputs"][output] is None:
            sys.exit(f"netsim: output {output} of {name} has no function")
    out = [table(parse_function(cell["outputs"][o]), inputs) for o in outputs]
    return [str(KIND["comb"])] + head + out, inputs, outputs


# Netlist


def load(netlist_json, top):
    with open(netlist_json) as handle:
        modules = json.load(handle)["modules"]
    leaves = {n: m for n, m in modules.items() if "blackbox" in m.get("attributes", {})}
    modules = {n: m for n, m in modules.items() if "blackbox" not in m.get("attributes", {})}
    if top not in modules:
        sys.exit(f"netsim: module {top} not in {netlist_json}")
    return modules, leaves


def flatten(modules, top):
    """Leaf cells of the hierarchy, each with its instance path and net bits.

    The top keeps its own bit numbers. Nets inside a kept submodule take new
    numbers above every number of the file.
    """
    highest = 1
    for module in modules.values():
        for item in list(module["ports"].values()) + list(module["cells"].values()):
            groups = [item["bits"]] if "bits" in item else item["connections"].values()
            for bits in groups:
                highest = max([highest] + [b for b in bits if isinstance(b, int)])
    cells, ties = [], []
    fresh = [highest]

    def expand(name, outer, path):
        module = modules[name]
        local = dict(outer)

        def resolve(bit):
            if not isinstance(bit, int):
                return bit
            if bit not in local:
                fresh[0] += 1
                local[bit] = fresh[0]
            return local[bit]

        for cell_name, cell in module["cells"].items():
            if cell["type"] not in modules:
                pins = {pin: [resolve(b) for b in bits] for pin, bits in cell["connections"].items()}
                cells.append((path + (cell_name,), cell["type"], pins))
                continue

            # Map the submodule's port bits to this module's nets, inputs
            # first. An output bit that the submodule ties to a constant or
            # to an input becomes a tie of the flat model.
            inner_module = modules[cell["type"]]
            inner, outputs = {}, []
            for pin, bits in cell["connections"].items():
                port = inner_module["ports"][pin]
                for inner_bit, bit in zip(port["bits"], bits):
                    if port["direction"] == "input":
                        if isinstance(inner_bit, int) and inner_bit not in inner:
                            inner[inner_bit] = resolve(bit)
                    else:
                        outputs.append((inner_bit, resolve(bit)))
            for inner_bit, bit in outputs:
                if not isinstance(bit, int):
                    continue
                if not isinstance(inner_bit, int):
                    ties.append((bit, inner_bit))
                elif inner_bit in inner:
                    ties.append((bit, inner[inner_bit]))
                else:
                    inner[inner_bit] = bit
            expand(cell["type"], inner, path + (cell_name,))

    identity = {}
    for port in modules[top]["ports"].values():
        identity.update({b: b for b in port["bits"] if isinstance(b, int)})
    expand(top, identity, ())
    return cells, ties


def numbering(modules, top, cells):
    """Dense net numbers, 0 and 1 for the constants."""
    index = {"0": 0, "1": 1, "x": 0, "z": 0}
    for port in modules[top]["ports"].values():
        for bit in port["bits"]:
            index.setdefault(bit, len(index) - 2)
    for cell_path, cell_type, pins in cells:
        for bits in pins.values():
            for bit in bits:
                index.setdefault(bit, len(index) - 2)
    return index, len(index) - 2


def write_model(modules, leaves, top, inputs, libraries, path, template):
    cells, ties = flatten(modules, top)
    if ties:
        sys.exit(f"netsim: {top} has {len(ties)} submodule outputs tied inside, not modelled")
    index, count = numbering(modules, top, cells)
    write_template(modules, top, cells, index, template)

    # one type line per cell type
    used = sorted({cell_type for _, cell_type, _ in cells})
    library = read_cells(libraries, set(used))
    types, pin_order = [], {}
    for name in used:
        if name.startswith("fakeregfile_") or name.startswith("fakeram7_"):
            ports_of = leaves[name]["ports"]
            width = lambda pin: len(ports_of[pin]["bits"])  # noqa: E731
            if name.startswith("fakeregfile_"):
                order = ["raddr_in", "ren_in", "wdata_in", "waddr_in", "wen_in", "wmask_in", "rclk", "wclk"]
                out = ["rdata_out"]
                kind, data, address = "regfile", width("rdata_out"), width("raddr_in")
            else:
                order = ["addr_in", "we_in", "wd_in", "clk", "ce_in"]
                out = ["rd_out"]
                kind, data, address = "ram", width("rd_out"), width("addr_in")
            depth = int(re.match(r"fake\w+?_(\d+)x(\d+)", name).group(1))
            types.append([str(KIND[kind]), name, str(len(order)), "1", str(depth), str(data), str(address)])
            pin_order[name] = (order, out)
            continue
        if name not in library:
            sys.exit(f"netsim: cell {name} not found in the Liberty files")
        line, ins, outs = describe(name, library[name])
        types.append(line)
        pin_order[name] = (ins, outs)
    type_index = {name: i for i, name in enumerate(used)}

    with open(path, "w") as handle:
        handle.write(f"netsim 1\nnets {count}\ntypes {len(types)}\n")
        for line in types:
            handle.write(" ".join(line) + "\n")
        handle.write(f"cells {len(cells)}\n")
        for cell_path, cell_type, pins in cells:
            ins, outs = pin_order[cell_type]
            fields = [str(type_index[cell_type])]
            for group in (ins, outs):
                for pin in group:
                    bits = pins.get(pin, [])
                    if cell_type.startswith("fake"):
                        width = len(leaves[cell_type]["ports"][pin]["bits"])
                        bits = bits + ["0"] * (width - len(bits))
                        fields.append(str(width))
                    fields += [str(index[b]) for b in (bits or ["0"])]
            handle.write(" ".join(fields) + "\n")

        # stimulus inputs in the order of replay.py
        handle.write(f"inputs {len(inputs)}\n")
        for width, name in inputs:
            port = modules[top]["ports"].get(name)
            if not port or port["direction"] != "input" or len(port["bits"]) != width:
                sys.exit(f"netsim: input {name} of the stimulus does not match the netlist")
            handle.write(f"{width} " + " ".join(str(index[b]) for b in port["bits"]) + "\n")
    return len(cells), count


def write_template(modules, top, cells, index, path):
    """SAIF text of every pin with @<net> where its activity goes."""
    unnamed = []
    with open(path, "w") as handle:
        handle.write(f"(INSTANCE {top}\n (NET\n")
        for name, port in modules[top]["ports"].items():
            width = len(port["bits"])
            for position, bit in enumerate(port["bits"]):
                pin = f"{name}\\[{position}\\]" if width > 1 else name
                handle.write(f"  ({pin} @{index[bit]})\n")
        handle.write(" )\n")

        # one scope per instance, nested inside the kept submodules
        scope = ()
        for cell_path, cell_type, pins in sorted(cells, key=lambda cell: cell[0]):
            if not all(SAIF_NAME.match(name) for name in cell_path):
                unnamed.append("/".join(cell_path))
                continue
            common = 0
            while common < min(len(scope), len(cell_path) - 1) and scope[common] == cell_path[common]:
                common += 1
            handle.write(" )\n" * (len(scope) - common))
            for name in cell_path[common:-1]:
                handle.write(f" (INSTANCE {sta_name(name)}\n")
            scope = cell_path[:-1]
            entries = []
            for pin, connection in pins.items():
                for position, bit in enumerate(connection):
                    label = f"{pin}\\[{position}\\]" if len(connection) > 1 else pin
                    entries.append(f"({label} @{index[bit]})")
            handle.write(f" (INSTANCE {sta_name(cell_path[-1])}\n  (NET {' '.join(entries)})\n )\n")
        handle.write(" )\n" * len(scope))
        handle.write(")\n")
    if unnamed:
        sys.exit(f"netsim: {top}, {len(unnamed)} cells whose names a SAIF file cannot hold, "
                 f"first {unnamed[0]}")


def write_activity(template, activity_path, top, path):
    toggles, high = {}, {}
    duration = None
    with open(activity_path) as handle:
        for line in handle:
            words = line.split()
            if words[0] == "duration":
                duration = int(words[1])
            else:
                toggles[words[0]], high[words[0]] = words[1], int(words[2])
    if duration is None:
        sys.exit(f"netsim: no duration in {activity_path}")
    states = {net: f"(T0 {duration - high[net]}) (T1 {high[net]}) (TC {toggles[net]})" for net in toggles}
    with open(template) as handle, open(path, "w") as output:
        output.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n')
        output.write(f'(DESIGN "{top}")\n(DIVIDER / )\n(TIMESCALE 1 ps)\n(DURATION {duration})\n')
        for line in handle:
            output.write(re.sub(r"@(\d+)", lambda match: states[match.group(1)], line))
        output.write(")\n")
    return duration


def compare_outputs(template, activity, top, rtl):
    """Toggles of every output bit against those of the RTL run."""
    nets = {}
    with open(template) as handle:
        next(handle)
        next(handle)
        for line in handle:
            if line.startswith(" )"):
                break
            pin, net = line.split()
            nets[pin[1:].replace("\\[", "[").replace("\\]", "]")] = net[1:-1]
    toggles = {}
    with open(activity) as handle:
        for line in handle:
            words = line.split()
            toggles[words[0]] = int(words[1])
    equal, differ, traced, replayed, first = 0, 0, 0, 0, None
    with open(rtl) as handle:
        for line in handle:
            name, bit, count = line.split()
            pin = f"{name}[{bit}]" if f"{name}[{bit}]" in nets else name
            replay = toggles[nets[pin]]
            traced += int(count)
            replayed += replay
            if replay == int(count):
                equal += 1
            else:
                differ += 1
                first = first or f"{pin} {count} against {replay}"
    print(f"netsim: {top}, {equal} of {equal + differ} output bits toggle as often as in the RTL run "
          f"({replayed} toggles against {traced})" + (f", first difference {first}" if first else ""))

    # The RTL run starts its storage from random values and the replay from
    # zero, so a bit that synthesis tied to a constant, or a counter, can
    # differ by a few toggles. A replay that went wrong differs by far more.
    if abs(replayed - traced) > 0.1 * traced:
        print(f"netsim: {top}, the output toggles differ from the RTL run by more than 10%")
        return False
    return True


def sta_name(name):
    # OpenSTA keeps the brackets of an escaped Verilog name escaped
    return name.replace("[", "\\[").replace("]", "\\]")


def main():
    command = sys.argv[1]
    if command == "model":
        netlist, netlist_json, top, output, template = sys.argv[2:7]
        libraries = sys.argv[7:]
        inputs = [(w, n) for d, w, n in ports(netlist, top) if d == "input"]
        modules, leaves = load(netlist_json, top)
        cells, nets = write_model(modules, leaves, top, inputs, libraries, output, template)
        print(f"netsim: {top}, {cells} cells and {nets} nets")
    elif command == "activity":
        template, activity, top, output = sys.argv[2:6]
        duration = write_activity(template, activity, top, output)
        print(f"netsim: {top}, pin activity over {duration} ps")
        if len(sys.argv) > 6 and not compare_outputs(template, activity, top, sys.argv[6]):
            sys.exit(1)
    else:
        sys.exit(f"netsim: unknown command {command}")


if __name__ == "__main__":
    main()
