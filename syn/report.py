#!/usr/bin/env python3
# =============================================================================
# report.py : worst slack, cell count and macro count of a flow run
# =============================================================================
"""Prints the figures of a flow run and fails when one cannot be read."""

import os
import pathlib
import re
import subprocess
import sys

work = pathlib.Path(sys.argv[1]).resolve()
variant = sys.argv[2]
flow = pathlib.Path(os.environ["FLOW_HOME"])
results = next(work.glob(f"results/asap7/*/{variant}"), None)
reports = next(work.glob(f"reports/asap7/*/{variant}"), None)
logs = next(work.glob(f"logs/asap7/*/{variant}"), None)
if results is None or reports is None:
    sys.exit(f"report: no flow results under {work}")

figures = {}

# Cells and macros after synthesis
stat = reports / "synth_stat.txt"
if not stat.exists():
    sys.exit(f"report: missing {stat.name}")
text = stat.read_text()
top = re.search(r"=== design hierarchy ===.*?^\s+(\d+)\s+\S+\s+sgof_top\s*$", text, re.S | re.M)
if not top:
    sys.exit("report: sgof_top cell count not found in synth_stat.txt")
figures["cells"] = int(top.group(1))
netlist = results / "1_2_yosys.v"
if not netlist.exists():
    sys.exit("report: missing 1_2_yosys.v")
macros = re.findall(r"^\s*(fake(?:ram|regfile)\w+)\s+\S+\s*\(", netlist.read_text(), re.M)
figures["ram_macros"] = len(macros)

# Timing: the final report after layout, or an STA run on the synthesized netlist
final = reports / "6_finish.rpt"
if final.exists():
    text = final.read_text()
    for corner_key, pattern in [("setup_wns", r"report_wns\s*\n-+\s*\nwns\s+(-?[\d.e+-]+)"),
                                ("hold_wns", r"report_worst_slack -min.*?\nworst slack\s+(-?[\d.e+-]+)")]:
        match = re.search(pattern, text, re.S)
        if not match:
            sys.exit(f"report: {corner_key} not found in 6_finish.rpt")
        figures[corner_key] = float(match.group(1))
else:
    sta = subprocess.run(["sta", "-no_init", "-exit", str(pathlib.Path(__file__).parent / "sta.tcl")],
                         env={**__import__("os").environ, "SGOF_NETLIST": str(results / "1_2_yosys.v"),
                              "SGOF_SDC": str(results / "1_2_yosys.sdc"),
                              "SGOF_PLATFORM": str(flow / "platforms/asap7")},
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (reports / "sgof_sta.log").write_text(sta.stdout)
    match = re.search(r"^worst slack(?: max)?\s+(-?[\d.]+)", sta.stdout, re.M)
    if sta.returncode != 0 or not match:
        sys.exit("report: STA of the synthesized netlist failed, see sgof_sta.log")
    figures["setup_wns"] = float(match.group(1))

for key, value in figures.items():
    print(f"{variant}: {key} {value}")
