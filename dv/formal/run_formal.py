#!/usr/bin/env python3
# =============================================================================
# run_formal.py : run the proofs and property simulations
# =============================================================================
"""Runs every task of the .sby files below and the simulation lists.

A proof or cover task passes only when SymbiYosys ends with PASS. FAIL,
UNKNOWN (an induction that did not close), ERROR, a time-out or a missing
status counts as a failure. The long stereo covers run only with --long, and
a run without it names them as not run.
"""

import argparse
import concurrent.futures as futures
import os
import pathlib
import re
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
BUILD = pathlib.Path(os.environ.get("SGOF_BUILD", ROOT / "build")).resolve() / "formal"
SBY_FILES = [HERE / "sgof_iter.sby", HERE / "sgof_warp_cache.sby", ROOT / "dv/sgm/formal/sgof_sgm_agg.sby",
             ROOT / "dv/sgm/formal/sgof_sgm_select.sby"]
SIM_LISTS = [HERE / "tests.txt", ROOT / "dv/sgm/formal/tests.txt"]

# Covers of 20 to 40 minutes each, kept out of CI for its run time
LONG_TASKS = {"sgm_read_cover", "sgm_select_cover"}


def sby_tasks():
    tasks = []
    for sby_file in SBY_FILES:
        in_tasks = False
        found = []
        for line in sby_file.read_text().splitlines():
            line = line.strip()
            if line.startswith("["):
                in_tasks = line == "[tasks]"
                continue
            if in_tasks and line and not line.startswith("#"):
                found.append((sby_file, line.split()[0]))
        # A file without tasks fails the run
        if not found:
            found.append((sby_file, None))
        tasks += found
    return tasks


def prove(sby_file, task, timeout):
    if task is None:
        return sby_file.name, "NO TASK", 0.0, f"{sby_file.name}: no task in [tasks]"
    workdir = BUILD / task
    start = time.time()
    cmd = ["sby", "-f", "-d", str(workdir), sby_file.name, task]
    try:
        result = subprocess.run(cmd, cwd=sby_file.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
        output = result.stdout
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        return task, "TIMEOUT", time.time() - start, output
    found = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    status = found[-1] if found else "NO STATUS"

    # An engine that reports a failure fails the task whatever the final status
    if re.search(r"engine_\d+ \([^)]*\) returned FAIL", output):
        status = "FAIL"
    return task, status, time.time() - start, output


def simulate(jobs):
    cmd = [sys.executable, str(ROOT / "dv/run_tests.py"), "-j", str(jobs), "--label", "formal-sim"]
    cmd += [str(path) for path in SIM_LISTS]
    result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print(result.stdout, end="", flush=True)
    found = re.findall(r"^formal-sim: (\d+) passed, (\d+) failed$", result.stdout, re.MULTILINE)
    if not found:
        return 0, 1
    passed, failed = (int(count) for count in found[-1])
    if result.returncode != 0 and failed == 0:
        failed = 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--no-sim", action="store_true")
    parser.add_argument("--long", action="store_true", help="also run the long stereo covers")
    args = parser.parse_args()

    passed, failed = 0, 0
    begin = time.time()

    # Property simulations
    if not args.no_sim:
        sim_passed, sim_failed = simulate(args.jobs)
        passed += sim_passed
        failed += sim_failed

    # Proofs
    tasks = sby_tasks()
    if not args.long:
        skipped = sorted(task for _, task in tasks if task in LONG_TASKS)
        tasks = [(sby_file, task) for sby_file, task in tasks if task not in LONG_TASKS]
        print(f"formal: not run here, for run time: {', '.join(skipped)}")
    BUILD.mkdir(parents=True, exist_ok=True)
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(prove, sby_file, task, args.timeout) for sby_file, task in tasks]
        for run in futures.as_completed(runs):
            task, status, seconds, output = run.result()
            (BUILD / f"{task}.log").write_text(output)
            if status == "PASS":
                passed += 1
                print(f"proof pass {task} ({seconds:.0f} s)", flush=True)
            else:
                failed += 1
                print(f"proof FAIL {task} ({status}, {seconds:.0f} s) log {BUILD / task}.log", flush=True)
                print("\n".join(line for line in output.splitlines() if "Assert failed" in line
                                or "summary" in line or "ERROR" in line)[-3000:])

    total = time.time() - begin
    print(f"formal: run time {total // 60:.0f} min {total % 60:.0f} s")

    if not tasks:
        failed += 1
        print("formal: no proof task found")
    print(f"formal: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
