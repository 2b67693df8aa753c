#!/usr/bin/env python3
"""Port changes of one unit in two top-level traces."""

import sys

from replay import INSTANCES, SCOPE

sys.path.insert(0, __file__.rsplit("/", 2)[0] + "/netlist")
from make_tb import ports  # noqa: E402


def changes(path, scope, names):
    """Every (step, value) of the named signals of one scope."""
    codes, where = {}, []
    found = {name: [] for name in names}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                where.append(words[2])
            elif words[0] == "$upscope":
                where.pop()
            elif words[0] == "$var" and tuple(where) == scope and words[4] in found:
                codes.setdefault(words[3], []).append(words[4])
            elif words[0] == "$enddefinitions":
                break
        step = 0
        for line in handle:
            if line[0] == "#":
                step = int(line[1:])
                continue
            if line[0] == "b":
                bits, code = line[1:].split()
            elif line[0] in "01xz":
                bits, code = line[0], line[1:].strip()
            else:
                continue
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
