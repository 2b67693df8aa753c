#!/usr/bin/env python3
"""Count the generic gates and flops of the largest modules by source line."""
import collections
import re
import sys

FLOP = re.compile(r"^\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH|SR)_")
MODULES = 12
LINES = 15


def where(src):
    # keep file and first line of the first source span
    match = re.match(r"(.*?):(\d+)", src.split("|")[0])
    if not match:
        return src or "?"
    return "%s:%s" % (match.group(1).split("/rtl/")[-1], match.group(2))


def main():
    # stream the netlist, so a unit of a million gates needs little memory
    gates = collections.defaultdict(collections.Counter)
    flops = collections.defaultdict(collections.Counter)
    module = None
    src = ""
    for line in (line for path in sys.argv[1:] for line in open(path)):
        fields = line.split(None, 2)
        if not fields:
            continue
        if fields[0] == "module":
            module = fields[1].lstrip("\\")
            src = ""
        elif fields[0] == "attribute" and fields[1] == "\\src":
            src = fields[2].strip().strip('"')
        elif fields[0] == "cell":
            kind = fields[1]
            if kind.startswith("$_"):
                gates[module][where(src)] += 1
                if FLOP.match(kind):
                    flops[module][where(src)] += 1
            src = ""
        elif fields[0] in ("wire", "end", "connect", "parameter", "process", "memory"):
            if fields[0] != "connect":
                src = ""

    # largest modules by their own gates, each with its largest lines
    ranked = sorted(gates, key=lambda name: -sum(gates[name].values()))
    for name in ranked[:MODULES]:
        total = sum(gates[name].values())
        print("%s: %d own cells, %d flops" % (name, total, sum(flops[name].values())))
        for line, count in gates[name].most_common(LINES):
            print("  %-44s %9d %6.1f%% %8d flops" % (line, count, 100.0 * count / total, flops[name][line]))
        print("")


if __name__ == "__main__":
    main()
