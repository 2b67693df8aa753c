#!/usr/bin/env python3
"""Place-and-route verdict of one routed unit."""

import pathlib
import re
import subprocess
import sys

TIMING = [
    "WC_setup_wns_ps", "WC_setup_tns_ps", "WC_hold_wns_ps", "WC_hold_tns_ps",
    "BC_setup_wns_ps", "BC_setup_tns_ps", "BC_hold_wns_ps", "BC_hold_tns_ps",
]
FIGURES = {
    "place": ["cells", "macros", "area_um2", "core_um2", "utilization_pct"] + TIMING,
    "route": ["cells", "macros", "area_um2", "core_um2", "utilization_pct", "nets", "routed_nets", "unrouted_nets"]
    + TIMING,
}
PLACE_STEPS = ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan", "2_2_floorplan_macro",
               "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
               "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized", "3_5_place_dp"]
STEPS = {"place": PLACE_STEPS, "route": PLACE_STEPS + ["4_1_cts", "5_1_grt", "5_2_route", "5_3_fillcell"]}
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    return path.read_text(errors="replace")


def figures(path, stage):
    found = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            raise Missing(f"unparsed line {number} of {path}: {line!r}")
        found[match.group(1)] = float(match.group(2))
    absent = [name for name in FIGURES[stage] if name not in found]
    if absent:
        raise Missing(f"{path} lacks {' '.join(absent)}")
    return found


def violations(logs, reports):
    # Take the router's own count after its last iteration, and check the
    # DRC report against it. The report is written by the same call.
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", read(logs / "5_2_route.log"))
    if not counts:
        raise Missing(f"no violation count in {logs / '5_2_route.log'}")
    listed = read(reports / "5_route_drc.rpt").count("violation type:")
    if listed != int(counts[-1]):
        raise Missing(f"5_route_drc.rpt lists {listed} violations, the router reported {counts[-1]}")
    return listed


def flow_time(logs, stage):
    seconds = 0.0
    peak = {}
    for step in STEPS[stage]:
        lines = [line for line in read(logs / f"{step}.log").splitlines() if line.startswith("Elapsed time:")]
        match = ELAPSED.match(lines[-1]) if lines else None
        if not match:
            raise Missing(f"no elapsed time in {logs / step}.log")
        hours, minutes, secs, kilobytes = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak[step] = int(kilobytes) / 1048576
    return seconds, peak


def netlist_verdict(path):
    verdicts = re.findall(r"^netlist: (PASS|FAIL)", read(path), re.M)
    if not verdicts:
        raise Missing(f"no verdict in {path}")
    return verdicts[-1]


def signed(value):
    text = f"{value:+,.0f}" if abs(value) >= 10 else f"{value:+.1f}"
    return text.replace("-", "\u2212")


def main():
    root, work, build, top = sys.argv[1], pathlib.Path(sys.argv[2]), sys.argv[3], sys.argv[4]
    stage = sys.argv[5] if len(sys.argv) > 5 else "route"
    if stage not in FIGURES:
        print(f"pnr_table: unknown stage {stage}")
        return 2
    reports = work / "reports/asap7" / f"{build}_{top}" / "base"
    logs = work / "logs/asap7" / f"{build}_{top}" / "base"

    # gather every figure, or stop on the first missing one
    try:
        values = figures(reports / "pnr_figures.txt", stage)
        if stage == "route":
            values["drc_violations"] = violations(logs, reports)
        seconds, peak = flow_time(logs, stage)
        netlist = netlist_verdict(work / f"netlist_{top}.log")
    except Missing as problem:
        print(f"pnr_table: {build} {top} FAIL, {problem}")
        return 2

    # Judge against the sign-off criteria of the stage. The flow repairs hold
    # only after CTS, so a placed unit is judged on setup alone.
    judged = [name for name in TIMING if name.endswith("wns_ps") and (stage == "route" or "setup" in name)]
    failing = [name for name in ("unrouted_nets", "drc_violations") if values.get(name, 0) != 0]
    failing += [name for name in judged if values[name] < 0]
    if netlist != "PASS":
        failing.append("netlist_reset")
    verdict = "FAIL" if failing else "PASS"

    # summary line and table row, with the commit the netlist came from
    commit = subprocess.run(["git", "-C", root, "describe", "--always", "--dirty", "--abbrev=7"],
                            capture_output=True, text=True).stdout.strip() or "unknown"
    top_step = max(peak, key=peak.get)
    print(f"{build} {top} {verdict} stage {stage} " + " ".join(f"{name} {values[name]:g}" for name in values)
          + f" peak_gb {peak[top_step]:.2f} peak_step {top_step} flow_minutes {seconds / 60:.0f}"
          + f" netlist_reset {netlist} commit {commit}" + (f" failing {' '.join(failing)}" if failing else ""))
    cells = [f"``{top}``", build, f"{values['cells']:,.0f}", f"{values['area_um2']:,.0f}",
             f"{values['utilization_pct']:.1f}%"]
    if stage == "route":
        cells += [f"{values['routed_nets']:,.0f}", f"{values['unrouted_nets']:.0f}", f"{values['drc_violations']:,}"]
    cells += [signed(values[f"{corner}_{check}_wns_ps"]) for corner in ("WC", "BC") for check in ("setup", "hold")]
    command = f"scripts/pnr.sh {build} <work> {top}"
    if stage == "place":
        command = "ALY_PNR_STAGE=place " + command
    cells += [f"{seconds / 60:.0f}", f"{peak[top_step]:.1f}", netlist.lower(), f"``{commit}``", f"``{command}``"]
    row = "pnr_row.rst" if stage == "route" else "pnr_place_row.rst"
    with open(reports / row, "w") as out:
        out.write("   * - " + "\n     - ".join(cells) + "\n")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
