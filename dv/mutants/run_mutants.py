#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its unit's tests
# =============================================================================
"""Runs the rows of the mutant table whose unit is listed in units.txt.

Each row is applied to its own copy of rtl/ and dv/. The mutant is killed
when a test of its unit fails (a mismatch, an assertion or the cycle
watchdog). A build error or a wall-clock time-out is no kill. A survivor
fails the run unless its test column says `waived: <reason>`, or says
`equivalent: ...`, in which case eqy must prove the mutated module equal to
the original (modules with flat ports only), or says
`known issue: <reason>`, which lists it as an open survivor that does not
fail the run.
"""

import argparse
import os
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


EQY_CONFIG = """[gold]
read_slang -D SYNTHESIS --ignore-assertions --top {top} {package} gold.sv
prep -top {top}

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top {top} {package} gate.sv
prep -top {top}

[strategy sat]
use sat
depth 5
"""


def prove_row(row, path, lines):
    work = WORK / row[0] / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    (work / "gold.sv").write_text((ROOT / row[3].split(":")[0]).read_text())
    (work / "gate.sv").write_text("".join(lines))
    (work / "proof.eqy").write_text(EQY_CONFIG.format(top=path.stem, package=ROOT / "rtl/pkg/sgof_pkg.sv"))
    result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, env={**os.environ, "TMPDIR": "/tmp"})
    (work / "eqy.log").write_text(result.stdout)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    return row[0], "equivalent" if proved else "not-proved", ""


def run_row(row):
    ident, unit, kind, location, operator, old, new, test = row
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
        return prove_row(row, path, lines)

    lists = [copy / name for name in UNIT_TESTS[unit] if (copy / name).exists()]
    if not lists:
        return ident, "no-tests", ""
    result = subprocess.run([sys.executable, str(copy / "dv/run_tests.py"), "-j", "1", "--timeout", "1800", "--first-fail", "--opt=-O0"]
                            + [str(name) for name in lists], cwd=copy, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    (WORK / f"{ident}.log").write_text(result.stdout)
    # Each copy holds several simulation builds, so it is removed once read
    shutil.rmtree(copy)
    if "build FAIL" in result.stdout:
        return ident, "build-error", ""
    failing = [line.split()[1] for line in result.stdout.splitlines()
               if line.startswith("FAIL ") and "time-out" not in line and "listed known issue" not in line]
    if failing:
        return ident, "killed", failing[0]
    return ident, "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", default=[], help="run only these mutant ids")
    args = parser.parse_args()

    units = {line.split()[0] for line in UNITS.read_text().splitlines()
             if line.strip() and not line.startswith("#")} if UNITS.exists() else set()
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:]] if TABLE.exists() else []
    rows = [row for row in rows if row[1] in units and (not args.only or row[0] in args.only)]
    if not rows:
        print("mutants: no unit has joined the mutant run")
        print("mutants: 0 passed, 1 failed")
        return 1

    killed = survived = listed = other = 0
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict((ident, (status, test)) for ident, status, test in pool.map(run_row, rows))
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
