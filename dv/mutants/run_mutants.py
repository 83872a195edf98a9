#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its unit's tests
# =============================================================================
"""Runs the rows of the mutant table whose unit is listed in units.txt.

The rows are deliberate test bugs. Each is applied to its own copy of rtl/
and dv/, never to the product. The mutant is killed when a test of its unit
fails (a mismatch, an assertion or the cycle watchdog). A build error or a
wall-clock time-out is no kill. A survivor fails the run unless its test
column says `waived: <reason>`, or says `equivalent: ...`, in which case the
eqy proof dv/mutants/eqy/<id>.eqy must prove the mutated RTL equal to the
original, or says `known issue: <reason>`, which lists it as an open
survivor that does not fail the run.

With --check, each row's old text is looked up in the RTL instead, and the
rows whose text has moved or is gone are listed.

The flow engine's table is the default. --table dv/mutants/sgm_mutants.tsv
runs the stereo engine's table with its own unit list,
dv/mutants/sgm_units.txt, and the stereo unit tests.
"""

import argparse
import os
import re
import concurrent.futures as futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ROOT / "dv/mutants/units.txt"
WORK = ROOT / "build/mutants"

# Unit testbench folders that exercise each unit
UNIT_TESTS = {
    "dma": ["dv/unit/dma/tests.txt"],
    "regs": ["dv/unit/ctrl/tests.txt", "dv/unit/regs/tests.txt"],
    "seq": ["dv/unit/ctrl/tests.txt", "dv/unit/seq/tests.txt"],
    "pyr": ["dv/unit/pyr/tests.txt"],
    "warp": ["dv/unit/warp/tests.txt"],
    "grad": ["dv/unit/grad/tests.txt", "dv/unit/recip/tests.txt"],
    "iter": ["dv/unit/iter/tests.txt"],
}

# Stereo engine units: their unit list where they have one, else the top level
SGM_TABLE = ROOT / "dv/mutants/sgm_mutants.tsv"
SGM_UNITS = ROOT / "dv/mutants/sgm_units.txt"
SGM_UNIT_TESTS = {
    "regs": ["dv/sgm/unit/ctrl/tests.txt"],
    "seq": ["dv/sgm/unit/ctrl/tests.txt"],
    "dma": ["dv/sgm/unit/dma/tests.txt"],
    "census": ["dv/sgm/tb/tests.txt"],
    "cost": ["dv/sgm/tb/tests.txt"],
    "agg": ["dv/sgm/unit/agg/tests.txt"],
    "select": ["dv/sgm/unit/select/tests.txt"],
}


EQY_DIR = ROOT / "dv/mutants/eqy"

# Table and unit map of this run, set by main
SETTINGS = {"table": TABLE, "unit_tests": UNIT_TESTS}


def prove_row(row, copy, jobs):
    work = WORK / row[0] / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    template = EQY_DIR / f"{row[0]}.eqy"
    if not template.exists():
        return row[0], "no-proof", ""
    text = template.read_text().format(gold=ROOT / "rtl", gate=copy / "rtl")
    (work / "proof.eqy").write_text(text)
    result = subprocess.run(["eqy", "-f", "-j", str(jobs), "proof.eqy"], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, env={**os.environ, "TMPDIR": "/tmp"})
    (WORK / f"{row[0]}.log").write_text(result.stdout)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    shutil.rmtree(work / "proof", ignore_errors=True)
    shutil.rmtree(copy)
    return row[0], "equivalent" if proved else "not-proved", ""


def run_row(row, eqy_jobs=1):
    ident, unit, kind, location, operator, old, new, test = row
    unit_tests = SETTINGS["unit_tests"]
    file, number = location.split(":")
    copy = WORK / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ["rtl", "dv"]:
        shutil.copytree(ROOT / folder, copy / folder)
    path = copy / file
    lines = path.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return ident, "line-gone", ""
    code = lines[index].split("//")[0].rstrip()
    lines[index] = lines[index].replace(code.strip(), new, 1)
    path.write_text("".join(lines))
    if test.startswith("equivalent:"):
        return prove_row(row, copy, eqy_jobs)

    lists = [copy / name for name in unit_tests[unit] if (copy / name).exists()]
    if not lists:
        return ident, "no-tests", ""

    # The test of the row runs first, and only tests whose build holds the
    # mutated file run at all. The models are built in the copy, and the
    # Verilator runtime objects are shared between all copies.
    lead = test.split()[0] if test and ":" not in test.split()[0] else ""
    cmd = [sys.executable, str(copy / "dv/run_tests.py"), "-j", "1", "--timeout", "1800", "--first-fail",
           "--opt=-O0", "--needs", file] + (["--lead", lead] if lead else []) + [str(name) for name in lists]
    env = {**os.environ, "SGOF_BUILD": str(copy / "build"), "SGOF_RUNTIME": str(WORK / "runtime")}
    result = subprocess.run(cmd, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, env=env)
    (WORK / f"{ident}.log").write_text(result.stdout)
    # Each copy holds several simulation builds, so it is removed once read
    shutil.rmtree(copy)
    if "build FAIL" in result.stdout:
        return ident, "build-error", ""
    closing = re.findall(r"^test: (\d+) passed, (\d+) failed$", result.stdout, re.MULTILINE)
    if not closing:
        return ident, "not-run", ""
    if closing[-1] == ("0", "0"):
        return ident, "no-tests", ""
    failing = [line.split()[1] for line in result.stdout.splitlines()
               if line.startswith("FAIL ") and "time-out" not in line and "listed known issue" not in line]
    if failing:
        return ident, "killed", failing[0]
    return ident, "survived", ""


def read_rows():
    table = SETTINGS["table"]
    lines = table.read_text().splitlines() if table.exists() else []
    lines = [line for line in lines if line.strip() and not line.startswith("#")]
    return [line.split("\t") for line in lines[1:]]


def check_rows(rows):
    """Prints where the old text of each row stands in the RTL now."""
    moved = gone = 0
    for row in rows:
        file, number = row[3].split(":")
        path = ROOT / file
        lines = path.read_text().splitlines() if path.exists() else []
        index = int(number) - 1
        if index < len(lines) and lines[index].strip() == row[5]:
            print(f"{row[0]} at {row[3]}")
            continue
        # Same file first, then the other files of the unit, nearest line first
        found = []
        for other in [path] + sorted(set(path.parent.glob("*.sv")) - {path}):
            if not other.exists() or other.name.endswith("_chk.sv"):
                continue
            hits = [n for n, text in enumerate(other.read_text().splitlines(), 1)
                    if " ".join(text.split()) == " ".join(row[5].split())]
            hits.sort(key=lambda n: abs(n - int(number)))
            found += [f"{other.relative_to(ROOT)}:{n}" for n in hits]
            if found:
                break
        if found:
            moved += 1
            print(f"{row[0]} moved from {row[3]} to {found[0]}"
                  + (f" (also matches {', '.join(found[1:])})" if len(found) > 1 else ""))
        else:
            gone += 1
            print(f"{row[0]} gone from {row[3]}: {row[5]}")
    print(f"mutants: {len(rows) - moved - gone} rows in place, {moved} moved, {gone} gone")
    return 0 if moved == gone == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", default=[], help="run only these mutant ids")
    parser.add_argument("--eqy-jobs", type=int, default=2, help="parallel partitions of one eqy proof")
    parser.add_argument("--check", action="store_true", help="only look up each row's old text in the RTL")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="mutant table to run")
    parser.add_argument("--units", type=pathlib.Path, default=None,
                        help="units whose rows run, by default the list of the table")
    args = parser.parse_args()
    table = (args.table if args.table.is_absolute() else pathlib.Path.cwd() / args.table).resolve()
    stereo = table == SGM_TABLE
    SETTINGS["table"] = table
    SETTINGS["unit_tests"] = SGM_UNIT_TESTS if stereo else UNIT_TESTS
    units_file = args.units or (SGM_UNITS if stereo else UNITS)
    global WORK
    if stereo:
        WORK = WORK / "sgm"
    if args.check:
        return check_rows(read_rows())

    units = {line.split()[0] for line in units_file.read_text().splitlines()
             if line.strip() and not line.startswith("#")} if units_file.exists() else set()
    rows = read_rows()
    rows = [row for row in rows if row[1] in units and (not args.only or row[0] in args.only)]
    if not rows:
        print("mutants: no unit has joined the mutant run")
        print("mutants: 0 passed, 1 failed")
        return 1

    killed = survived = listed = other = 0
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict((ident, (status, test)) for ident, status, test in pool.map(lambda row: run_row(row, args.eqy_jobs), rows))
    for row in rows:
        status, test = results[row[0]]
        waived = row[7].startswith("waived:")
        open_issue = row[7].startswith("known issue:")
        print(f"{row[0]} {row[1]:5s} {row[3]:32s} {status:12s} {test or row[7]}")
        if status in ("killed", "equivalent"):
            killed += 1
        elif status == "survived" and waived:
            survived += 1
        elif status == "survived" and open_issue:
            listed += 1
        else:
            other += 1
    print(f"mutants: {killed} killed or proved equivalent, {survived} waived survivors, {listed} survivors listed as known issues, "
          f"{other} survived or not run")
    print(f"mutants: {killed + survived} passed, {other} failed")
    return 0 if other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
