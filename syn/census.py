#!/usr/bin/env python3
"""Count multipliers and flop bits of one elaborated unit from a Yosys JSON dump."""
import collections
import json
import re
import sys

FLOP_TYPES = re.compile(r"^\$_?(a|s)?(dff|dffe|sdffe|sdffce|adffe|aldff|aldffe|dffsr|dffsre)(_.*)?$")


def source(cell):
    # keep file and first line of the source span
    src = cell.get("attributes", {}).get("src", "?").split("|")[0]
    match = re.match(r"(.*?):(\d+)", src)
    if not match:
        return src
    return "%s:%s" % (match.group(1).split("/rtl/")[-1], match.group(2))


def width(cell, port):
    return int(cell["parameters"].get(port + "_WIDTH", "0"), 2)


def main():
    dump, top = sys.argv[1], sys.argv[2]
    design = json.load(open(dump))["modules"]

    # instance counts of every module below the top
    counts = collections.Counter({top: 1})
    order = [top]
    for name in order:
        for cell in design[name]["cells"].values():
            if cell["type"] in design:
                if cell["type"] not in order:
                    order.append(cell["type"])
    for name in order:
        for cell in design[name]["cells"].values():
            if cell["type"] in design:
                counts[cell["type"]] += counts[name]

    # walk every cell once per instance of its module
    multipliers = collections.Counter()
    flops = collections.Counter()
    for name in order:
        for cell in design[name]["cells"].values():
            kind = cell["type"]
            if kind == "$mul":
                shape = "%d x %d -> %d" % (width(cell, "A"), width(cell, "B"), width(cell, "Y"))
                multipliers[(source(cell), shape)] += counts[name]
            elif FLOP_TYPES.match(kind):
                bits = int(cell["parameters"].get("WIDTH", "1"), 2)
                flops[source(cell)] += bits * counts[name]

    total_mul = sum(multipliers.values())
    total_flop = sum(flops.values())
    print("census: %s, %d multipliers, %d flop bits" % (top, total_mul, total_flop))
    print("multipliers (source, operand widths, count):")
    for (where, shape), count in sorted(multipliers.items()):
        print("  %-40s %-18s %5d" % (where, shape, count))
    print("largest flop groups (source, bits):")
    for where, bits in flops.most_common(20):
        print("  %-40s %8d" % (where, bits))


if __name__ == "__main__":
    main()
