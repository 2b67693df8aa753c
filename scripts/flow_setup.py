# Shared setup of the netlist checks

import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOPS = {"large": "aly_top", "small": "aly_top_small"}
UNITS = ["aly_cfg", "aly_pm", "aly_rd", "aly_qr", "aly_mmse", "aly_idft", "aly_white", "aly_lin",
         "aly_kb_dispatch", "aly_kb", "aly_kb_collect", "aly_llr", "aly_wr"]


def setup(script, fail_exit):
    """Parse <build> <out> <work>..., and return them with the top and the slow-corner libraries."""
    if len(sys.argv) < 4 or sys.argv[1] not in TOPS:
        fail_exit(f"usage: {script} large|small <out> <synthesis work folder>...")
    build = sys.argv[1]
    out = Path(sys.argv[2]).resolve()
    folders = [Path(folder).resolve() for folder in sys.argv[3:]]
    out.mkdir(parents=True, exist_ok=True)
    os.environ["TMPDIR"] = "/tmp"
    flow = os.environ.get("FLOW_HOME") or fail_exit("set FLOW_HOME to the flow folder of OpenROAD-flow-scripts")

    # ask the flow for the slow-corner libraries of the build
    text = subprocess.run(["make", "-s", "-f", f"{flow}/Makefile", f"DESIGN_CONFIG={ROOT}/syn/config.mk",
                           f"ALY_BUILD={build}", "print-WC_LIB_FILES"],
                          capture_output=True, text=True, cwd="/tmp").stdout
    match = re.search(r"^WC_LIB_FILES: (.*)$", text, re.M) or fail_exit("no slow-corner libraries from the flow")
    return build, out, folders, TOPS[build], match.group(1).split()
