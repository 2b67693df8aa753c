#!/usr/bin/env python3
"""RTL coverage report"""

import argparse
import collections
import os
import re
import sys

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def parse_dat(path, points):
    """Add the counts of one Verilator coverage file, ignoring the hierarchy."""
    with open(path, encoding="latin-1") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            fields.pop("h", None)
            ident = (fields.get("f", ""), int(fields.get("l", 0)), int(fields.get("n", 0)),
                     fields.get("t", ""), fields.get("o", ""))
            entry = points.setdefault(ident, {"count": 0, "lines": fields.get("S", "")})
            entry["count"] += int(count)


def span(text):
    """Lines of a Verilator S field such as 12 or 5-6,9."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_table(path, columns):
    """Rows of a tab-separated file without comments or blank lines."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for text in table:
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != columns or not all(field.strip() for field in fields):
                sys.exit(f"coverage: {path}: malformed row: {text.rstrip()}")
            rows.append(fields)
    return rows


def exclusion_lines(path, scope):
    """Source lines that an exclusion names: all, lines A-B or function NAME."""
    if scope == "all":
        return None
    kind, _, value = scope.partition(" ")
    if kind == "lines":
        first, _, last = value.partition("-")
        return range(int(first), int(last or first) + 1)
    if kind == "function":
        with open(os.path.join(ROOT, path), encoding="utf-8") as source:
            text = source.read().split("\n")
        pattern = re.compile(r"\bfunction\b.*\b" + re.escape(value) + r"\s*\(")
        for first, line in enumerate(text):
            if pattern.search(line):
                for last in range(first, len(text)):
                    if re.match(r"\s*endfunction\b", text[last]):
                        return range(first + 1, last + 2)
    sys.exit(f"coverage: exclusion {path} {scope}: not found")


def known(item):
    path = os.path.join(ROOT, "dv/known_failures.txt")
    if not os.path.exists(path):
        return False
    with open(path, encoding="utf-8") as listed:
        return any(text.strip() == f"coverage {item}" for text in listed)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="+", help="coverage files to merge")
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.tsv"))
    parser.add_argument("--cover-points", default=os.path.join(HERE, "cover_points.tsv"))
    parser.add_argument("--missed", help="write the missed lines and branches here")
    parser.add_argument("--totals", metavar="LABEL",
                        help="print only the totals, under this label, and pass")
    args = parser.parse_args()
    brief = args.totals is not None

    # merge every run
    points = {}
    for path in args.data:
        parse_dat(path, points)
    if not brief:
        print(f"coverage: {len(args.data)} data files merged")

    # keep the RTL outside the checkers
    rtl = {ident: entry for ident, entry in points.items()
           if ident[0].startswith("rtl/") and not ident[0].startswith("rtl/checkers/")
           and ident[3] in ("line", "branch")}
    if not rtl:
        print("coverage: FAIL: no line or branch of rtl/ in the data")
        return 1

    # drop the excluded points, each exclusion with its reason
    failures = []
    exclusions = read_table(args.exclusions, 3)
    if not brief:
        print("coverage: exclusions")
    for path, scope, reason in exclusions:
        wanted = exclusion_lines(path, scope)
        matched = [ident for ident in rtl if ident[0] == path
                   and (wanted is None or ident[1] in wanted)]
        for ident in matched:
            del rtl[ident]
        plural = "" if len(matched) == 1 else "s"
        if brief:
            continue
        print(f"  {path} {scope}: {len(matched)} point{plural}, {reason}")
        if not matched:
            print(f"coverage: FAIL: exclusion {path} {scope} matches no point")
            failures.append(f"exclusion {path} {scope}")

    # lines and branches by unit folder
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed = []
    for ident, entry in sorted(rtl.items()):
        path, line, _, kind, label = ident
        hit = entry["count"] > 0
        folder = path.split("/")[1]
        for number in span(entry["lines"]):
            key = (path, number)
            line_hits[folder][key] = line_hits[folder].get(key, False) or hit
        if label != "block":
            branches[folder][1] += 1
            branches[folder][0] += hit
        if not hit:
            missed.append(f"{path}:{line}: {kind} {label}")

    rows = []
    totals = [0, 0, 0, 0]
    for folder in sorted(set(line_hits) | set(branches)):
        line_hit = sum(line_hits[folder].values())
        line_total = len(line_hits[folder])
        branch_hit, branch_total = branches[folder]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        rows.append((folder, line_hit, line_total, branch_hit, branch_total))
    rows.append(("total", *totals))
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])

    # cover points of the test plan, summed over instances and builds
    user = collections.Counter()
    for ident, entry in points.items():
        if ident[3] == "user":
            user[ident[4]] += entry["count"]
    plan = read_table(args.cover_points, 2)
    if brief:
        reached = sum(1 for name, _ in plan if user[name] > 0)
        print(f"coverage: {args.totals}: lines {line_percent:.1f}% ({totals[0]}/{totals[1]}),"
              f" branches {branch_percent:.1f}% ({totals[2]}/{totals[3]}),"
              f" {reached} of {len(plan)} cover points")
        return 0

    print("coverage: lines and branches of rtl/ by folder")
    print(f"  {'folder':<8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for folder, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"  {folder:<8} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):>6.1f}"
              f" {branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):>6.1f}")
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as listing:
            listing.write("\n".join(missed) + "\n")
        print(f"coverage: {len(missed)} missed points listed in {args.missed}")

    print("coverage: cover points of the test plan")
    for name, test in plan:
        if name not in user:
            state = "MISSED, not in the data"
        elif user[name] == 0:
            state = "MISSED"
        else:
            state = f"hit {user[name]} times"
        print(f"  {name:<26} {test:<24} {state}")
        if state.startswith("MISSED"):
            failures.append(name)

    # verdict, with the known failures of dv/known_failures.txt
    if line_percent < LINE_LIMIT:
        failures.append("lines")
    if branch_percent < BRANCH_LIMIT:
        failures.append("branches")
    unexpected = 0
    for item in failures:
        if known(item):
            print(f"coverage: known failure: coverage {item}")
        else:
            print(f"coverage: FAIL: coverage {item}")
            unexpected += 1
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}% "
          f"(limit {LINE_LIMIT:.0f}% each), {unexpected} failures, "
          f"{len(failures) - unexpected} known")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
