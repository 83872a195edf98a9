#!/usr/bin/env python3
# =============================================================================
# report.py : figures of synthesis and layout runs
# =============================================================================
"""Prints the figures of a flow run and fails when one cannot be read.

    report.py synth WORK VARIANT [--paths FILE]
    report.py pnr WORK VARIANT UNIT...
    report.py top LOG STAGE

Every line of a report that is read must parse. A missing report, section or
figure, an unparsed line or a failed timing run ends the script with an error.
A layout that misses its pass rule (every net routed, power grid connected, no router DRC
violation, no negative setup or hold slack at any corner) is printed as FAIL
and ends the script with status 1. So is a synthesized netlist with negative
setup slack or with any endpoint under the setup margin (10 % of the clock
period unless --margin names another).
"""

import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys

CLOCK_PERIOD_PS = 2083.0
PORT_PATHS = ("from_unit", "to_unit", "through")
MARGIN_PS = 0.1 * CLOCK_PERIOD_PS
CORNERS = ("WC", "BC")
TOP = "sgof_top"


class ReportError(Exception):
    pass


def need(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    return path.read_text()


def run_dir(work, kind, nickname, variant):
    path = work / kind / "asap7" / nickname / variant
    if not path.is_dir():
        raise ReportError(f"no {kind} folder {path}")
    return path


# -----------------------------------------------------------------------------
# Synthesis statistics
# -----------------------------------------------------------------------------

STAT_LINE = [
    re.compile(r"^\d+\. Printing statistics\.$"),
    re.compile(r"^Found gzip magic in file `[^']+', decompressing using zlib\.$"),
    re.compile(r"^=== (?P<module>.+) ===$"),
    re.compile(r"^\s+\+-+(Local Count|Count including submodules)[^.]*\.$"),
    re.compile(r"^\s+\|\s+\+-(Local Area|Area including submodules)[^.]*\.$"),
    re.compile(r"^\s+\|\s+\|\s*$"),
    re.compile(r"^\s+(?P<count>\d+|-)\s+(?P<area>[-\d.E+]+)\s+(?P<name>\S+)$"),
    re.compile(r"^\s+(?P<count>\d+|-)\s+-\s+(?P<what>[a-z ]+)$"),
    re.compile(r"^\s+(?P<count>\d+)\s+(?P<area>[-\d.E+]+)\s+(?P<name>\S+)\s*$"),
    re.compile(r"^\s+Chip area for (top )?module '\\(?P<module>\S+)': (?P<area>[\d.]+)$"),
    re.compile(r"^\s+of which used for sequential elements: [\d.]+ \(([\d.]+|-?nan)%\)$"),
]


def parse_stat(text):
    """Module sections of synth_stat.txt: local cell counts, types and areas."""
    modules = {}
    hierarchy = None
    current = None
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        match = None
        for pattern in STAT_LINE:
            match = pattern.match(line)
            if match:
                break
        if not match:
            raise ReportError(f"synth_stat.txt line {number} not parsed: {line.strip()}")
        groups = match.groupdict()
        if "module" in groups and line.startswith("==="):
            current = groups["module"]
            if current == "design hierarchy":
                hierarchy = {"cells": None, "types": {}, "area": None}
            else:
                modules[current] = {"cells": None, "types": {}, "area": None}
            continue
        if "module" in groups:
            if current == "design hierarchy":
                hierarchy["area"] = float(groups["area"])
            elif current is not None:
                modules[current]["area"] = float(groups["area"])
            continue
        if current is None or "name" not in groups:
            continue
        target = hierarchy if current == "design hierarchy" else modules[current]
        name = groups["name"]
        if name == "cells":
            target["cells"] = int(groups["count"])
        elif name.endswith("_ASAP7_75t_R") or name.startswith("fake"):
            target["types"][name] = target["types"].get(name, 0) + int(groups["count"])
    if hierarchy is None and len(modules) == 1:
        # A design of one module gets no hierarchy section
        hierarchy = dict(next(iter(modules.values())))
    if hierarchy is None:
        raise ReportError("synth_stat.txt has no design hierarchy section")
    for name, figures in list(modules.items()) + [("design hierarchy", hierarchy)]:
        if figures["cells"] is None and figures["area"] == 0.0 and not figures["types"]:
            figures["cells"] = 0
        if figures["cells"] is None:
            raise ReportError(f"synth_stat.txt: no cell count for {name}")
    return modules, hierarchy


def unit_of(module):
    if "$" not in module:
        return "top"
    path = module.split("$", 1)[1].split(".")
    return path[1] if len(path) > 1 else "top"


def macro_areas(flow):
    """Outline area of every fakeram macro in the platform LEF files, um2."""
    areas = {}
    for lef in sorted((flow / "platforms/asap7/lef").glob("fake*.lef")):
        size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", lef.read_text(), re.M)
        if not size:
            raise ReportError(f"no SIZE in {lef.name}")
        areas[lef.stem] = float(size.group(1)) * float(size.group(2))
    return areas


def synth_figures(reports, flow):
    modules, hierarchy = parse_stat(need(reports / "synth_stat.txt"))
    lef_areas = macro_areas(flow)
    macros = {name: count for name, count in hierarchy["types"].items() if name.startswith("fake")}
    for name in macros:
        if name not in lef_areas:
            raise ReportError(f"macro {name} has no LEF")
    units = collections.defaultdict(lambda: {"cells": 0, "macros": 0, "macro_area": 0.0})
    for module, figures in modules.items():
        unit = units[unit_of(module)]
        unit["cells"] += figures["cells"]
        for name, count in figures["types"].items():
            if name.startswith("fake"):
                unit["macros"] += count
                unit["macro_area"] += count * lef_areas[name]
    if hierarchy["area"] is None:
        raise ReportError("synth_stat.txt: no chip area")
    return {
        "cells": hierarchy["cells"],
        "area_um2": hierarchy["area"],
        "macros": sum(macros.values()),
        "macro_area_um2": sum(count * lef_areas[name] for name, count in macros.items()),
        "macro_types": macros,
        "units": dict(units),
    }


# -----------------------------------------------------------------------------
# Slow-corner timing of the synthesized netlist
# -----------------------------------------------------------------------------



def netlist_sta(results, reports, flow, macros, paths_file, margin):
    script = pathlib.Path(__file__).parent / "sta.tcl"
    env = {**os.environ,
           "SGOF_NETLIST": str(results / "1_2_yosys.v"),
           "SGOF_SDC": str(results / "1_2_yosys.sdc"),
           "SGOF_PLATFORM": str(flow / "platforms/asap7"),
           "SGOF_MACROS": " ".join(sorted(macros)),
           "SGOF_MARGIN": f"{margin:.1f}",
           "SGOF_TOP": "sgof_sgm_top" if results.parent.name.startswith("sgof_sgm_") else TOP}
    for key in ("SGOF_NETLIST", "SGOF_SDC"):
        if not pathlib.Path(env[key]).exists():
            raise ReportError(f"missing {env[key]}")
    sta = subprocess.run(["sta", "-no_init", "-exit", str(script)], env=env, stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True)
    log = reports / "sgof_sta.log"
    log.write_text(sta.stdout)
    if sta.returncode != 0:
        raise ReportError(f"STA of the synthesized netlist failed, see {log}")
    worst = re.search(r"^worst slack max (-?[\d.]+)$", sta.stdout, re.M)
    total = re.search(r"^tns max (-?[\d.]+)$", sta.stdout, re.M)
    if not worst or not total:
        raise ReportError(f"no worst slack or TNS in {log}")

    # Endpoints under the margin and the ten worst endpoints: startpoint,
    # endpoint and slack on one line each
    paths = path_list(sta.stdout, "paths", log)
    worst_paths = path_list(sta.stdout, "worst", log)
    if paths_file:
        write_paths(paths_file, paths, worst_paths, margin)
    return float(worst.group(1)), float(total.group(1)), paths


def path_list(text, name, log):
    section = re.search(rf"^sgof_{name} begin$(.*?)^sgof_{name} end$", text, re.M | re.S)
    if not section:
        raise ReportError(f"no {name} list in {log}")
    paths = []
    for line in section.group(1).splitlines():
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 3:
            raise ReportError(f"path line not parsed: {line}")
        try:
            paths.append((fields[0], fields[1], float(fields[2])))
        except ValueError:
            raise ReportError(f"path line not parsed: {line}") from None
    return paths


def path_unit(pin):
    if "/" not in pin:
        return "port"
    name = pin.split("/")[0]
    return name.split(".")[0] if name.startswith("u_") else "top"


def write_paths(target, paths, worst_paths, margin):
    groups = collections.defaultdict(list)
    for start, end, slack in paths:
        groups[(path_unit(start), path_unit(end))].append((slack, start, end))
    lines = [f"Endpoints with less than {margin:.0f} ps setup slack at the slow corner "
             f"(clock period {CLOCK_PERIOD_PS:.0f} ps), worst path per endpoint, "
             f"grouped by start unit and end unit.", f"Endpoints: {len(paths)}", ""]
    for (start_unit, end_unit), items in sorted(groups.items(), key=lambda item: min(item[1])[0]):
        items.sort()
        lines.append(f"{start_unit} -> {end_unit}: {len(items)} endpoints, worst {items[0][0]:.1f} ps")
        for slack, start, end in items:
            lines.append(f"  {slack:8.1f}  {start}  ->  {end}")
        lines.append("")
    lines.append("Ten worst endpoints:")
    for start, end, slack in worst_paths:
        lines.append(f"  {slack:8.1f}  {path_unit(start)} -> {path_unit(end)}  {start}  ->  {end}")
    lines.append("")
    pathlib.Path(target).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(target).write_text("\n".join(lines))


# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

TIME_LINE = re.compile(r"^Elapsed time: (?P<time>[\d:.]+)\[h:\]min:sec\. .*Peak memory: (?P<kb>\d+)KB\.$")


def seconds(text):
    value = 0.0
    for part in text.split(":"):
        value = value * 60 + float(part)
    return value


def layout_figures(work, variant, unit, flow):
    pattern = re.compile(rf"sgof_{unit}_w\d+_s\d+_l\d+")
    found = [path.name for path in (work / "results/asap7").glob(f"sgof_{unit}_*")
             if pattern.fullmatch(path.name)]
    if len(found) != 1:
        raise ReportError(f"expected one layout result for {unit} under {work}, found {len(found)}")
    nickname = found[0]
    results = run_dir(work, "results", nickname, variant)
    reports = run_dir(work, "reports", nickname, variant)
    logs = run_dir(work, "logs", nickname, variant)
    figures = synth_figures(reports, flow)
    row = {"unit": unit, "cells": figures["cells"], "macros": figures["macros"]}

    # Router violations after the last iteration
    route_log = need(logs / "5_2_route.log")
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", route_log, re.M)
    if not counts:
        raise ReportError(f"{unit}: no violation count in 5_2_route.log")
    row["drc"] = int(counts[-1])

    # Routed nets and slack per corner
    sta_log = logs / "sgof_pnr_sta.log"
    text = need(sta_log)
    nets = re.search(r"^sgof_pnr nets (\d+) unrouted (\d+)$", text, re.M)
    if not nets:
        raise ReportError(f"{unit}: no net count in {sta_log.name}")
    row["nets"] = int(nets.group(1))
    row["unrouted"] = int(nets.group(2))
    parasitics = re.search(r"^sgof_pnr parasitics (\S+)$", text, re.M)
    if not parasitics:
        raise ReportError(f"{unit}: no parasitics line in {sta_log.name}")
    row["parasitics"] = parasitics.group(1)
    areas = re.findall(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", text, re.M)
    if not areas:
        raise ReportError(f"{unit}: no design area in {sta_log.name}")
    row["area_um2"] = float(areas[-1][0])
    row["utilization"] = float(areas[-1][1])
    for net in ("VDD", "VSS"):
        match = re.search(rf"^sgof_pnr power {net} (pass|fail)$", text, re.M)
        if not match:
            raise ReportError(f"{unit}: no power grid check of {net} in {sta_log.name}")
        row[f"power_{net}"] = match.group(1) == "pass"
    for corner in CORNERS:
        for check in ("max", "min"):
            match = re.search(rf"^sgof_pnr slack {corner} {check} worst (-?[\d.]+) tns (-?[\d.]+)$",
                              text, re.M)
            if not match:
                raise ReportError(f"{unit}: no {check} slack at {corner} in {sta_log.name}")
            row[f"{check}_{corner}"] = (float(match.group(1)), float(match.group(2)))

    # Worst port paths at the slow corner
    for kind in PORT_PATHS:
        match = re.search(rf"^sgof_pnr port {kind} (?:(none)|(-?[\d.]+) (\S+) (\S+))$", text, re.M)
        if not match:
            raise ReportError(f"{unit}: no {kind} port path in {sta_log.name}")
        row[kind] = None if match.group(1) else (float(match.group(2)), match.group(3), match.group(4))

    # Run time and peak memory over the stage logs
    total = 0.0
    peak = 0
    for log in sorted(logs.glob("*.log")):
        if log.name.startswith("sgof_"):
            continue
        lines = [line for line in log.read_text().splitlines() if line.startswith("Elapsed time:")]
        if not lines:
            raise ReportError(f"{unit}: no run time in {log.name}")
        for line in lines:
            match = TIME_LINE.match(line)
            if not match:
                raise ReportError(f"{unit}: run time line not parsed in {log.name}: {line}")
            total += seconds(match.group("time"))
            peak = max(peak, int(match.group("kb")))
    row["hours"] = total / 3600
    row["peak_gb"] = peak / 1024 / 1024

    # Detailed routing alone, the step that sets the memory a unit needs
    route_peak = [int(TIME_LINE.match(line).group("kb")) for line in route_log.splitlines()
                  if line.startswith("Elapsed time:") and TIME_LINE.match(line)]
    if not route_peak:
        raise ReportError(f"{unit}: no peak memory in 5_2_route.log")
    row["route_gb"] = max(route_peak) / 1024 / 1024
    row["pass"] = (row["unrouted"] == 0 and row["drc"] == 0 and row["power_VDD"] and row["power_VSS"]
                   and all(row[f"{check}_{corner}"][0] >= 0
                           for corner in CORNERS for check in ("max", "min")))
    return row


def sdc_value(name):
    text = need(pathlib.Path(__file__).parent / "constraints.sdc")
    match = re.search(rf"^set {name}\s+([\d.]+)$", text, re.M)
    if not match:
        raise ReportError(f"no {name} in constraints.sdc")
    return float(match.group(1))


def print_ports(rows):
    """Slacks of port paths are taken against the port budgets. A path from
    unit A into unit B has at least the slack of A's path to the port plus
    that of B's path from the port, less the overlap of the two budgets. A
    path that also crosses a unit with a port-to-port path loses that unit's
    port-to-port delay. Worst paths of every unit are combined, so the
    figures are bounds, and the wires between units are not counted."""
    period = sdc_value("clock_period")
    overlap = period - 50.0 - sdc_value("input_max") - sdc_value("output_max")
    text = need(pathlib.Path(__file__).parent / "constraints.sdc")
    if not re.search(r"^set_clock_uncertainty 50 ", text, re.M):
        raise ReportError("clock uncertainty in constraints.sdc is not 50 ps")
    print("Worst paths from and to ports that face another unit, WC, slack in ps against the port budgets")
    for row in rows:
        for kind in PORT_PATHS:
            path = row[kind]
            shown = "none" if path is None else f"{path[0]:.2f} {path[1]} {path[2]}"
            print(f"{row['unit']:10} {kind:9} {shown}")
    outs = [row["to_unit"][0] for row in rows if row["to_unit"] is not None]
    ins = [row["from_unit"][0] for row in rows if row["from_unit"] is not None]
    throughs = [row["through"][0] for row in rows if row["through"] is not None]
    if not outs or not ins:
        raise ReportError("no port paths to combine")
    margin = min(outs) + min(ins) - overlap
    print(f"Between two units, at least: {min(outs):.2f} + {min(ins):.2f} - {overlap:.0f} = {margin:.2f} ps")
    if throughs:
        chain = margin + min(throughs) - overlap
        print(f"Through one more unit, at least: {margin:.2f} + {min(throughs):.2f} - {overlap:.0f} "
              f"= {chain:.2f} ps")


def print_layout(rows):
    print("Worst slack and TNS in ps per check and corner; hours and peak memory over the flow steps, "
          "and peak memory of detailed routing")
    print(f"{'unit':6} {'cells':>6} {'macros':>6} {'area_um2':>8} {'routed':6} {'drc':>4}  "
          f"{'setup_WC':>14} {'hold_WC':>14} {'setup_BC':>14} {'hold_BC':>14} {'power':5} {'hours':>5} "
          f"{'peak_GB':>7} {'route_GB':>8} result")
    for row in rows:
        cells = [f"{row[key][0]:.2f}/{row[key][1]:.2f}" for key in ("max_WC", "min_WC", "max_BC", "min_BC")]
        routed = "yes" if row["unrouted"] == 0 else f"no({row['unrouted']})"
        power = "ok" if row["power_VDD"] and row["power_VSS"] else "open"
        print(f"{row['unit']:6} {row['cells']:6} {row['macros']:6} {row['area_um2']:8.0f} {routed:6} "
              f"{row['drc']:4}  {cells[0]:>14} {cells[1]:>14} {cells[2]:>14} {cells[3]:>14} "
              f"{power:5} {row['hours']:5.2f} {row['peak_gb']:7.2f} {row['route_gb']:8.2f} "
              f"{'pass' if row['pass'] else 'FAIL'}")


# -----------------------------------------------------------------------------
# Assembled design
# -----------------------------------------------------------------------------

CHECKS = {"max": "setup", "min": "hold"}
# Warnings that the platform libraries give in every run: arcs of a few cells
# that the fast library has and the slow one lacks (1111), timing groups on
# output pins (1212) and a macro library read for both corners (1140). Any
# other warning or error fails the run.
TOP_WARNINGS = {"1111", "1140", "1212"}


def top_fault(line):
    if line.startswith("Error"):
        return True
    if not line.startswith("Warning"):
        return False
    code = re.match(r"Warning (\d+):", line)
    return code is None or code.group(1) not in TOP_WARNINGS


def top_figures(log):
    """Slack lines of top_sta.tcl. Every corner and check must have its worst
    slack, TNS and at least one path between units, and the log must end
    with the done line and hold no error and no warning outside TOP_WARNINGS."""
    text = need(log)
    faults = [line for line in text.splitlines() if top_fault(line)]
    if faults:
        raise ReportError(f"{log}: {faults[0]}")
    if not re.search(r"^sgof_top done$", text, re.M):
        raise ReportError(f"{log} does not end with the done line")
    wire = re.search(r"^sgof_top wire (\S+) um .* branch (\S+) fF (\S+) ps$", text, re.M)
    wires = re.search(r"^sgof_top wires (\d+) load_pins (\d+)$", text, re.M)
    if not wire or not wires:
        raise ReportError(f"no wire model lines in {log}")
    clocks = re.findall(r"^sgof_top clock (\S+) reference (\S+) WC (\S+) BC (\S+) chip_delay WC (\S+) BC (\S+) "
                        r"balanced WC (\S+) BC (\S+)$", text, re.M)
    if not clocks:
        raise ReportError(f"no chip clock lines in {log}")
    rows = []
    for corner in CORNERS:
        for check in ("max", "min"):
            match = re.search(rf"^sgof_top slack {corner} {check} worst (-?[\d.]+) tns (-?[\d.]+)$", text, re.M)
            if not match:
                raise ReportError(f"no {check} slack at {corner} in {log}")
            paths = {}
            for kind in ("all", "between"):
                found = re.findall(rf"^sgof_top path {kind} {corner} {check} (-?[\d.]+) (\S+) (\S+) (\S+) (\S+)$",
                                   text, re.M)
                if not found:
                    raise ReportError(f"no {kind} {check} path at {corner} in {log}")
                paths[kind] = [(float(slack), source, sink, start, end) for slack, source, sink, start, end in found]
            rows.append({"corner": corner, "check": check, "worst": float(match.group(1)),
                         "tns": float(match.group(2)), "all": paths["all"][0],
                         "between": paths["between"]})
    return rows, wire.groups(), wires.groups(), clocks


def print_top(rows, wire, wires, clocks, stage):
    print(f"Assembled design on the {stage} unit netlists, wire of {wire[0]} um between units "
          f"({wire[1]} fF and {wire[2]} ps a branch), {wires[0]} nets, {wires[1]} load pins, slack in ps")
    print("Chip clock tree, ps: unit instance, clock at its reference flop WC / BC, chip delay WC / BC")
    for instance, _, arrival_wc, arrival_bc, delay_wc, delay_bc, _, _ in clocks:
        print(f"  {instance:26} {float(arrival_wc):7.2f} / {float(arrival_bc):6.2f}   "
              f"{float(delay_wc):7.2f} / {float(delay_bc):6.2f}")
    for row in rows:
        between = row["between"][0]
        print(f"top_sta: {stage} {row['corner']} {CHECKS[row['check']]} worst {row['worst']:.2f} "
              f"tns {row['tns']:.2f} between_units {between[0]:.2f}")
    for row in rows:
        print(f"Worst {CHECKS[row['check']]} path of each pair of units at {row['corner']}:")
        for slack, source, sink, start, end in row["between"]:
            print(f"  {slack:9.2f}  {source:>26} -> {sink:26}  {start}  ->  {end}")
    for row in rows:
        slack, source, sink, start, end = row["all"]
        print(f"Worst {CHECKS[row['check']]} path at {row['corner']}: {slack:.2f}  {start}  ->  {end}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["synth", "pnr", "top"])
    parser.add_argument("work")
    parser.add_argument("variant")
    parser.add_argument("units", nargs="*")
    parser.add_argument("--paths", help="write the endpoints under the slack margin here")
    parser.add_argument("--margin", type=float, default=MARGIN_PS, help="setup margin of synth in ps")
    args = parser.parse_args()
    if args.kind == "top":
        rows, wire, wires, clocks = top_figures(pathlib.Path(args.work))
        print_top(rows, wire, wires, clocks, args.variant)
        passed = all(row["worst"] >= 0 for row in rows)
        print(f"top_sta: {'pass' if passed else 'FAIL'}")
        return 0 if passed else 1
    if "FLOW_HOME" not in os.environ:
        raise ReportError("FLOW_HOME is not set")
    flow = pathlib.Path(os.environ["FLOW_HOME"])
    work = pathlib.Path(args.work).resolve()

    if args.kind == "synth":
        found = sorted((work / "results/asap7").glob(f"sgof_*w*/{args.variant}"))
        if len(found) != 1:
            raise ReportError(f"expected one synthesis result under {work}, found {len(found)}")
        results = found[0]
        reports = work / "reports/asap7" / results.parent.name / args.variant
        figures = synth_figures(reports, flow)
        worst, total, paths = netlist_sta(results, reports, flow, figures["macro_types"], args.paths,
                                          args.margin)
        name = args.variant
        print(f"{name}: cells {figures['cells']}")
        print(f"{name}: area_um2 {figures['area_um2']:.0f}")
        print(f"{name}: ram_macros {figures['macros']}")
        print(f"{name}: macro_area_um2 {figures['macro_area_um2']:.0f}")
        for macro, count in sorted(figures["macro_types"].items()):
            print(f"{name}: macro {macro} {count}")
        for unit, row in sorted(figures["units"].items()):
            print(f"{name}: unit {unit} cells {row['cells']} macros {row['macros']} "
                  f"macro_area_um2 {row['macro_area']:.0f}")
        print(f"{name}: setup_wns_ps {worst}")
        print(f"{name}: setup_tns_ps {total}")
        print(f"{name}: endpoints_under_{args.margin:.0f}ps {len(paths)}")
        met = worst >= 0 and total == 0 and not paths
        print(f"{name}: setup {'met' if met else 'FAIL'} at a margin of {args.margin:.1f} ps")
        return 0 if met else 1

    if not args.units:
        raise ReportError("pnr needs the list of units")
    rows = [layout_figures(work, args.variant, unit, flow) for unit in args.units]
    print_layout(rows)
    print_ports(rows)
    return 0 if all(row["pass"] for row in rows) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        sys.exit(f"report: {error}")
