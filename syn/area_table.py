#!/usr/bin/env python3
"""Roll the per-module Yosys statistics of one unit up into its submodules."""
import collections
import re
import sys

FLOP = re.compile(r"^\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH|SR)_")


def parse_stat(path):
    # local cells by type and submodule counts of every module
    modules = {}
    name = None
    section = None
    for line in open(path):
        header = re.match(r"^=== (.*) ===$", line.strip())
        if header:
            name = header.group(1)
            section = None
            if name != "design hierarchy":
                modules[name] = {"cells": collections.Counter(), "subs": collections.Counter()}
            continue
        if name is None or name == "design hierarchy":
            continue
        fields = line.split()
        if len(fields) == 2 and fields[0].isdigit():
            if fields[1] == "cells":
                section = "cells"
            elif fields[1] == "submodules":
                section = "subs"
            elif section and re.match(r"^\s+\d+\s{3}\S", line):
                modules[name][section][fields[1]] += int(fields[0])
            else:
                section = None
    # A module mapped on its own lists its submodules, black boxes there,
    # among its cells.
    for module in modules.values():
        for kind in [kind for kind in module["cells"] if kind in modules]:
            module["subs"][kind] += module["cells"].pop(kind)
    return modules


def main():
    folder, top = sys.argv[1], sys.argv[2]
    modules = parse_stat(folder + "/stat.txt")

    # only some modules were mapped: list each with its own cells
    if top == "--list":
        print("%-72s %10s %9s" % ("module", "cells", "flop_bits"))
        for name, module in modules.items():
            cells = sum(count for kind, count in module["cells"].items() if kind.startswith("$_"))
            flops = sum(count for kind, count in module["cells"].items() if FLOP.match(kind))
            print("%-72s %10d %9d" % (name, cells, flops))
        return
    if top not in modules:
        sys.exit("area_table: top %s not in %s/stat.txt" % (top, folder))

    # totals of every module with its submodules
    memo = {}

    def own(name):
        cells = modules[name]["cells"]
        gates = sum(count for kind, count in cells.items() if kind not in modules)
        flops = sum(count for kind, count in cells.items() if FLOP.match(kind))
        macros = sum(count for kind, count in cells.items() if kind.startswith("fake"))
        return (gates, flops, macros)

    def totals(name):
        if name not in memo:
            sums = own(name)
            for sub, count in modules[name]["subs"].items():
                if sub not in modules:
                    sys.exit("area_table: submodule %s of %s has no statistics" % (sub, name))
                sums = tuple(a + count * b for a, b in zip(sums, totals(sub)))
            memo[name] = sums
        return memo[name]

    # Group the modules of one source module, named before the first $,
    # because slang gives every instance its own module.
    def base(name):
        return name.split("$")[0]

    def short(name):
        return name.split(".", 1)[1] if "." in name else name

    def table(parent, grouped):
        total = totals(parent)[0]
        entries = collections.OrderedDict()
        for sub, count in modules[parent]["subs"].items():
            key = base(sub) if grouped else short(sub)
            entry = entries.setdefault(key, [0, 0, 0, 0])
            entry[0] += count
            for index, value in enumerate(totals(sub)):
                entry[index + 1] += count * value
        entries["(own logic)"] = [1] + list(own(parent))
        print("%-44s %5s %10s %7s %9s %7s" % ("submodule", "inst", "cells", "share", "flop_bits", "macros"))
        for key, (count, cells, flops, macros) in sorted(entries.items(), key=lambda item: -item[1][1]):
            print("%-44s %5d %10d %6.1f%% %9d %7d" % (key, count, cells, 100.0 * cells / max(total, 1), flops, macros))

    whole = totals(top)
    print("area: %s, %d cells, %d flop bits, %d macros (generic gates before mapping)" % (top, whole[0], whole[1], whole[2]))
    table(top, True)
    print("")
    print("instances of %s" % top)
    table(top, False)

    # one level further down in the largest instance of every group over a
    # tenth of the unit
    largest = {}
    for sub in modules[top]["subs"]:
        if not modules[sub]["subs"]:
            continue
        if base(sub) not in largest or totals(sub)[0] > totals(largest[base(sub)])[0]:
            largest[base(sub)] = sub
    for sub in sorted(largest.values(), key=lambda name: -totals(name)[0]):
        group = sum(count * totals(name)[0] for name, count in modules[top]["subs"].items() if base(name) == base(sub))
        if group * 10 < whole[0]:
            continue
        print("")
        print("inside %s, the largest %s (%d cells)" % (short(sub), base(sub), totals(sub)[0]))
        table(sub, True)

    # cell types of the whole unit
    kinds = collections.Counter()

    def gather(name, factor):
        for kind, count in modules[name]["cells"].items():
            if kind not in modules:
                kinds[kind] += factor * count
        for sub, count in modules[name]["subs"].items():
            gather(sub, factor * count)

    gather(top, 1)
    print("")
    print("cell types:")
    for kind, count in kinds.most_common():
        print("  %-24s %10d" % (kind, count))


if __name__ == "__main__":
    main()
