#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines with shuf and pick each fault
# =============================================================================
"""Draws one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, half from the control
units and half from the datapath units. Each drawn line gets the first fault
of a fixed operator list, in an order fixed by the line, that changes it.
Rows already in the table are kept, and new draws only add rows.

The flow engine's table is the default. With --table dv/mutants/sgm_mutants.tsv
the lines are drawn from the stereo engine's units under rtl/sgm/, the rows
are numbered S01 on, and each row names the test of its unit that runs first.
"""

import argparse
import hashlib
import os
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
NOTE = "# Deliberate test bugs. Each row is applied only to a copy of the RTL, never to the product."

CONTROL_UNITS = ["regs", "seq", "dma"]
DATAPATH_UNITS = ["pyr", "warp", "grad", "iter"]

# Stereo engine table: units under rtl/sgm/, row prefix and the test of each
# unit that runs first, taken from the list its mutants run
SGM_TABLE = ROOT / "dv/mutants/sgm_mutants.tsv"
SGM_CONTROL_UNITS = ["regs", "seq", "dma"]
SGM_DATAPATH_UNITS = ["census", "cost", "agg", "select"]
SGM_LEAD_TESTS = {
    "regs": "sgm_single_job",
    "seq": "sgm_single_job",
    "dma": "sgm_widths_lat1",
    "census": "sgm_ndisp_32",
    "cost": "sgm_ndisp_32",
    "agg": "agg_ndisp32",
    "select": "sel_ndisp32",
}

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("le-to-lt", r"<=(?=\s*[A-Za-z0-9_(])", "<"),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("shift-right-less", r">>> ?([0-9]+)", None),
]


def candidate_lines(folder):
    lines = []
    for path in sorted(folder.glob("*.sv")):
        if path.name.endswith("_chk.sv"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or code.strip().startswith(("assert", "import", "module", "localparam",
                                                             "parameter", "input", "output", "logic",
                                                             "typedef", "end", "`")):
                continue
            if mutate(code, path, number) is not None:
                lines.append(f"{path.relative_to(ROOT)}:{number}")
    return lines


ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=))")


def mutate(text, path, number):
    # Only the right-hand side of an assignment is mutated
    match = ASSIGNMENT.match(text)
    head, text = (match.group(1), text[match.end():]) if match else ("", text)
    result = mutate_expression(text, path, number)
    return None if result is None else (result[0], head + result[1])


def mutate_expression(text, path, number):
    order = list(range(len(OPERATORS)))
    seed = int(hashlib.sha1(f"{path.name}:{number}".encode()).hexdigest(), 16)
    order = order[seed % len(order):] + order[:seed % len(order)]
    for index in order:
        name, pattern, replacement = OPERATORS[index]
        match = re.search(pattern, text)
        if not match:
            continue
        if name == "shift-right-less":
            amount = int(match.group(1))
            if amount < 2:
                continue
            new = text[:match.start()] + f">>> {amount - 1}" + text[match.end():]
        else:
            new = text[:match.start()] + replacement + text[match.end():]
        if new != text:
            return name, new
    return None


def shuf(lines, count, source):
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input="\n".join(lines),
                            stdout=subprocess.PIPE, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True, help="lines to draw for these units")
    parser.add_argument("--source-name", default="sungrebe-mutants")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="table to add the rows to")
    args = parser.parse_args()

    table = args.table if args.table.is_absolute() else pathlib.Path.cwd() / args.table
    stereo = table.resolve() == SGM_TABLE
    units_folder = ROOT / "rtl/sgm" if stereo else ROOT / "rtl"
    control_units = SGM_CONTROL_UNITS if stereo else CONTROL_UNITS
    known_units = control_units + (SGM_DATAPATH_UNITS if stereo else DATAPATH_UNITS)
    prefix = "S" if stereo else "M"
    if stereo and not set(args.units) <= set(known_units):
        parser.error(f"stereo units are {' '.join(known_units)}")

    source = pathlib.Path(os.environ.get("SGOF_BUILD", ROOT / "build")) / "mutant_random_source"
    source.parent.mkdir(exist_ok=True)
    source.write_bytes(hashlib.sha512(args.source_name.encode()).digest() * 4096)

    rows = table.read_text().splitlines() if table.exists() else [NOTE, "id\tunit\tkind\tlocation\toperator\told\tnew\ttest"]
    data = [row.split("\t") for row in rows if row.strip() and not row.startswith("#")][1:]
    taken = {row[3] for row in data}
    # Rows that left the table keep their ids retired
    next_id = max([int(row[0][1:]) for row in data], default=0) + 1

    candidates = []
    for unit in args.units:
        candidates += [line for line in candidate_lines(units_folder / unit) if line not in taken]
    for location in shuf(candidates, args.count, source):
        file, number = location.split(":")
        path = ROOT / file
        text = path.read_text().splitlines()[int(number) - 1]
        name, new = mutate(text.split("//")[0].rstrip(), path, int(number))
        unit = (ROOT / file).parent.relative_to(units_folder).parts[0]
        kind = "control" if unit in control_units else "datapath"
        test = SGM_LEAD_TESTS[unit] if stereo else "-"
        rows.append("\t".join([f"{prefix}{next_id:02d}", unit, kind, location, name, text.strip(), new.strip(), test]))
        next_id += 1
    table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
