#!/usr/bin/env python3
"""Sum the mapped cells and area of a kept hierarchy per submodule of the top."""
import re
import sys


def main():
    text = open(sys.argv[1]).read()

    # own cells and area of every kept module
    own = {}
    for section in text.split("\n=== ")[1:]:
        name = section.split(" ===", 1)[0].strip()
        if name == "design hierarchy":
            continue
        cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", section, re.M)
        area = re.search(r"Chip area for module '\\?(.*)': ([0-9.]+)", section)
        if not cells or not area:
            sys.exit("area_mapped: no cells or area for %s" % name)
        own[name] = (int(cells.group(1)), float(area.group(2)))

    # nesting from the indentation of the hierarchy section
    if "=== design hierarchy ===" not in text:
        sys.exit("area_mapped: no design hierarchy section")
    tree = []
    for line in text.split("=== design hierarchy ===")[1].splitlines():
        match = re.match(r"^\s+\d+\s+\S+ (\s*)(\S+)$", line)
        if match and match.group(2) in own:
            tree.append((len(match.group(1)), match.group(2)))
        elif tree and line.strip() == "":
            break
    if not tree:
        sys.exit("area_mapped: empty design hierarchy")
    top = tree[0][1]

    # add every module into the top-level submodule that holds it
    groups = {}
    order = []
    base = tree[0][0]
    holder = None
    for depth, name in tree[1:]:
        if depth <= base + 1:
            holder = name
            order.append(name)
            groups[name] = [0, 0.0]
        groups[holder][0] += own[name][0]
        groups[holder][1] += own[name][1]
    cells = sum(value[0] for value in own.values())
    area = sum(value[1] for value in own.values())
    print("mapped: %s, %d cells, %.1f um2" % (top, cells, area))
    # the modules under every top-level submodule, for the largest one
    members = {}
    for depth, name in tree[1:]:
        if depth <= base + 1:
            holder = name
        members.setdefault(holder, []).append(name)

    rows = [(name.split("$")[0], name.split(".", 1)[-1], groups[name][0], groups[name][1]) for name in order]
    rows.append(("(own logic)", "", own[top][0], own[top][1]))

    # one row per source module, then one per instance
    summed = {}
    for module, _, count, size in rows:
        entry = summed.setdefault(module, [0, 0, 0.0])
        entry[0] += 1
        entry[1] += count
        entry[2] += size
    print("%-44s %5s %10s %12s %7s" % ("submodule", "inst", "cells", "area_um2", "share"))
    for module, (number, count, size) in sorted(summed.items(), key=lambda item: -item[1][2]):
        print("%-44s %5d %10d %12.1f %6.1f%%" % (module, number, count, size, 100.0 * size / area))
    print("")
    print("%-44s %5s %10s %12s %7s" % ("instance", "", "cells", "area_um2", "share"))
    for _, instance, count, size in sorted(rows, key=lambda row: -row[3]):
        print("%-44s %5s %10d %12.1f %6.1f%%" % (instance or "(own logic)", "", count, size, 100.0 * size / area))

    largest = max(order, key=lambda name: groups[name][1])
    print("")
    print("inside %s (%d cells, %.1f um2)" % (largest.split(".", 1)[-1], groups[largest][0], groups[largest][1]))
    for name in sorted(members[largest], key=lambda name: -own[name][1]):
        label = "(own logic)" if name == largest else name.split(".")[-1] + " (" + name.split("$")[0] + ")"
        print("%-44s %5s %10d %12.1f %6.1f%%" % (label, "", own[name][0], own[name][1], 100.0 * own[name][1] / groups[largest][1]))


if __name__ == "__main__":
    main()
