#!/usr/bin/env python3
"""Split an elaborated RTLIL design into one file per module, with its submodules as black boxes."""
import os
import re
import sys


def main():
    design, folder = sys.argv[1], sys.argv[2]
    os.makedirs(folder, exist_ok=True)

    # collect the text, ports and instances of every module
    modules = {}
    order = []
    name = None
    lines = []
    pending = []
    for line in open(design):
        stripped = line.strip()
        if name is None:
            if stripped.startswith("module "):
                name = stripped.split()[1]
                lines = pending + [line]
                pending = []
            elif stripped.startswith("attribute "):
                pending.append(line)
            else:
                pending = []
            continue
        lines.append(line)
        if stripped == "end" and not line.startswith(" "):
            modules[name] = lines
            order.append(name)
            name = None

    # Leave out the library cells, which every run reads from Liberty.
    boxes = set(module for module, text in modules.items()
                if any(line.strip() == "attribute \\blackbox 1" for line in text))
    order = [module for module in order if module not in boxes]

    # every module's ports, for the black-box stubs
    ports = {}
    for module, text in modules.items():
        ports[module] = [line for line in text if re.match(r"^\s*wire\b.*\b(input|output|inout)\b", line)]

    # one file per module: its own text, then a stub of each submodule
    index = open(os.path.join(folder, "modules.txt"), "w")
    for number, module in enumerate(order):
        text = modules[module]
        used = set()
        for line in text:
            match = re.match(r"^\s*cell (\S+) ", line)
            if match and match.group(1) in modules and match.group(1) not in boxes:
                used.add(match.group(1))
        path = os.path.join(folder, "module_%04d.il" % number)
        with open(path, "w") as out:
            out.writelines(text)
            for sub in sorted(used):
                out.write("attribute \\blackbox 1\nmodule %s\n" % sub)
                out.writelines(ports[sub])
                out.write("end\n")
        index.write("%s %s\n" % (path, module))
    index.close()


if __name__ == "__main__":
    main()
