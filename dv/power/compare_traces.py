#!/usr/bin/env python3
"""Port changes of one unit in two top-level traces."""

import sys

from replay import INSTANCES, SCOPE, ports, read_header, value_change


def changes(path, scope, names):
    """Every (step, value) of the named signals of one scope."""
    found = {name: [] for name in names}
    with open(path) as handle:
        codes = {}
        for code, entries in read_header(handle).items():
            for where, name, width in entries:
                if where == scope and name in found:
                    codes.setdefault(code, []).append(name)
        step = 0
        for line in handle:
            if line[0] == "#":
                step = int(line[1:])
                continue
            change = value_change(line)
            if change is None:
                continue
            bits, code = change
            for name in codes.get(code, ()):
                found[name].append((step, bits))
    return found


def main():
    first, second, netlist, unit = sys.argv[1:5]
    names = [n for d, w, n in ports(netlist, unit)]
    scope = SCOPE + INSTANCES[unit]
    a = changes(first, scope, names)
    b = changes(second, scope, names)
    differing = 0
    for name in names:
        if not a[name] or not b[name]:
            sys.exit(f"compare: {unit}.{name} is not in both traces")

        # steps where the two traces change to different values
        steps = [x[0] for x, y in zip(a[name], b[name]) if x != y]
        if len(a[name]) != len(b[name]) or steps:
            differing += 1
            print(f"compare: {unit}.{name}, {len(a[name])} and {len(b[name])} changes, "
                  f"{len(steps)} differ, first at step {steps[0] if steps else '-'}, "
                  f"last at step {steps[-1] if steps else '-'}")
    print(f"compare: {unit}, {len(names) - differing} of {len(names)} ports change alike in both traces")


if __name__ == "__main__":
    main()
