#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the testbenches of tests.txt lists
# =============================================================================
"""Runs the tests named in tests.txt files.

A line is `<name> <top> [-GParam=value ...] [+plusarg ...] [gen=<args>]
[post=<args>] [timeout=<seconds>]`, or `<name> py <script> [args ...]` for a Python check. After a
passing simulation, post= runs dv/model/flow_error.py on the case and on the
flow file named by +flow_dump, with the given arguments, and its exit code
decides the test. Tests named in dv/known_issues.txt run and are reported, but
do not fail the run.
"""

import argparse
import concurrent.futures as futures
import hashlib
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = pathlib.Path(os.environ.get("SGOF_BUILD", ROOT / "build")).resolve()


def parse_list(path):
    tests = []
    folder = path.parent
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        tokens = shlex.split(line)
        test = {"name": tokens[0], "folder": folder, "params": [], "plusargs": [], "gen": None, "post": None}
        if tokens[1] == "py":
            test["py"] = tokens[2:]
        else:
            test["top"] = tokens[1]
            for token in tokens[2:]:
                if token.startswith("-G"):
                    test["params"].append(token)
                elif token.startswith("+"):
                    test["plusargs"].append(token)
                elif token.startswith("gen="):
                    test["gen"] = token[4:].split(",")
                elif token.startswith("timeout="):
                    test["timeout"] = int(token[8:])
                elif token.startswith("post="):
                    test["post"] = [item for item in token[5:].split(",") if item]
                else:
                    raise SystemExit(f"{path}: cannot parse token {token!r}")
            if test["post"] is not None:
                dumps = [arg for arg in test["plusargs"] if arg.startswith("+flow_dump=")]
                if test["gen"] is None or len(dumps) != 1:
                    raise SystemExit(f"{path}: {tokens[0]}: post= needs gen= and one +flow_dump=<file>")
                test["flow_dump"] = dumps[0][len("+flow_dump="):]
        tests.append(test)
    return tests


OPT = ["-O1"]


def build_key(test):
    text = " ".join([str(test["folder"]), test["top"], OPT[0]] + sorted(test["params"]))
    digest = hashlib.sha1(text.encode()).hexdigest()[:10]
    return f"{test['folder'].name}_{test['top']}_{digest}"


def build(key, test, jobs, opt):
    out = BUILD / "sim" / key
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
        "--top-module", test["top"], "-Mdir", str(out / "obj"), "-o", "sim",
        "--build-jobs", str(jobs), "-CFLAGS", opt,
        "-f", str(test["folder"] / "files.f"),
    ] + test["params"]
    start = time.time()
    result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    log.write_text(result.stdout)
    ok = result.returncode == 0 and (out / "obj" / "sim").exists()
    return key, ok, time.time() - start, log


def initial_seed(name):
    return int(hashlib.sha1(name.encode()).hexdigest()[:7], 16) + 1


def run(test, key, timeout):
    name = test["name"]
    out = BUILD / "run" / name
    out.mkdir(parents=True, exist_ok=True)
    log = out / "run.log"
    start = time.time()
    try:
        if "py" in test:
            cmd = [sys.executable] + test["py"]
        else:
            cmd = [str(BUILD / "sim" / key / "obj" / "sim")] + test["plusargs"]
            if test["gen"] is not None:
                case = out / "case"
                gen = [sys.executable, str(ROOT / "dv/model/gen_case.py")] + test["gen"] + ["--out", str(case)]
                result = subprocess.run(gen, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                        text=True, timeout=timeout)
                if result.returncode != 0:
                    log.write_text(result.stdout)
                    return name, False, time.time() - start, log, "case generation failed"
                cmd.append(f"+case_dir={case}")
            if test.get("flow_dump"):
                (out / test["flow_dump"]).unlink(missing_ok=True)
            # Random initial state of every register and RAM, seeded by the test name
            cmd += ["+verilator+rand+reset+2", f"+verilator+seed+{initial_seed(name)}"]
        # The log is written as the run goes, so a time-out keeps what was printed
        timeout = test.get("timeout") or timeout
        with log.open("w") as handle:
            result = subprocess.run(cmd, cwd=ROOT if "py" in test else out, stdout=handle,
                                    stderr=subprocess.STDOUT, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        with log.open("a") as handle:
            handle.write(f"wall-clock time-out after {timeout} s\n")
        return name, False, time.time() - start, log, "wall-clock time-out"
    stdout = log.read_text()
    if "py" in test:
        ok = result.returncode == 0
    else:
        lines = stdout.splitlines()
        ok = (result.returncode == 0 and "TB PASS" in lines
              and not any(line.startswith(("%Error", "%Fatal")) for line in lines))
    if ok and test.get("post") is not None:
        return post_step(test, out, log, start, timeout)
    return name, ok, time.time() - start, log, "" if ok else f"exit {result.returncode}"


# Endpoint error of the flow the engine wrote, against the float64 model
def post_step(test, out, log, start, timeout):
    name = test["name"]
    script = ROOT / "dv/model/flow_error.py"
    if not script.exists():
        with log.open("a") as handle:
            handle.write(f"post: {script.relative_to(ROOT)} is missing\n")
        return name, False, time.time() - start, log, "post step missing"
    cmd = [sys.executable, str(script), "--case", str(out / "case"), "--flow", str(out / test["flow_dump"])]
    cmd += test["post"]
    try:
        result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        with log.open("a") as handle:
            handle.write("post: wall-clock time-out\n")
        return name, False, time.time() - start, log, "post step wall-clock time-out"
    with log.open("a") as handle:
        handle.write(f"post: {' '.join(cmd[1:])}\n{result.stdout}post: exit {result.returncode}\n")
    ok = result.returncode == 0
    return name, ok, time.time() - start, log, "" if ok else f"post step exit {result.returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+", type=pathlib.Path)
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--filter", default="")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--label", default="test")
    parser.add_argument("--first-fail", action="store_true", help="stop at the first failing test")
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the simulation models")
    args = parser.parse_args()
    OPT[0] = args.opt

    tests = []
    for path in args.lists:
        tests += [t for t in parse_list(path.resolve()) if args.filter in t["name"]]
    known = set()
    known_file = ROOT / "dv/known_issues.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])

    # Sequential run that stops at the first failure, building only what it needs
    if args.first_fail:
        built = {}
        passed, failed = [], []
        for test in tests:
            key = build_key(test) if "top" in test else None
            if key is not None and key not in built:
                built[key] = build(key, test, 2, args.opt)[1]
                print(f"build {'ok  ' if built[key] else 'FAIL'} {key}", flush=True)
            if key is not None and not built[key]:
                failed.append(test["name"])
                print(f"FAIL {test['name']} (build failed)", flush=True)
                break
            name, ok, seconds, log, reason = run(test, key, args.timeout)
            if ok:
                passed.append(name)
                print(f"pass {name} ({seconds:.0f} s)", flush=True)
            elif name in known:
                print(f"FAIL {name} ({reason}, listed known issue) log {log.relative_to(ROOT)}", flush=True)
            else:
                failed.append(name)
                print(f"FAIL {name} ({reason}) log {log.relative_to(ROOT)}", flush=True)
                print(f"{args.label}: stopped at the first failure")
                break
        print(f"{args.label}: {len(passed)} passed, {len(failed)} failed")
        return 1 if failed or not tests else 0

    # Builds
    builds = {}
    for test in tests:
        if "top" in test:
            builds.setdefault(build_key(test), test)
    failed_builds = set()
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for key, ok, seconds, log in pool.map(lambda item: build(item[0], item[1], 2, args.opt), builds.items()):
            print(f"build {'ok  ' if ok else 'FAIL'} {key} ({seconds:.0f} s)", flush=True)
            if not ok:
                failed_builds.add(key)
                print(log.read_text()[-3000:])

    # Runs
    passed, failed, known_failed = [], [], []
    jobs = []
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test in tests:
            key = build_key(test) if "top" in test else None
            if key in failed_builds:
                failed.append(test["name"])
                print(f"FAIL {test['name']} (build failed)", flush=True)
                continue
            jobs.append(pool.submit(run, test, key, args.timeout))
        for job in futures.as_completed(jobs):
            if job.cancelled():
                continue
            name, ok, seconds, log, reason = job.result()
            if not ok and args.first_fail and name not in known:
                for other in jobs:
                    other.cancel()
            if ok:
                passed.append(name)
                print(f"pass {name} ({seconds:.0f} s)", flush=True)
            elif name in known:
                known_failed.append(name)
                print(f"FAIL {name} ({reason}, listed known issue) log {log.relative_to(ROOT)}", flush=True)
            else:
                failed.append(name)
                print(f"FAIL {name} ({reason}) log {log.relative_to(ROOT)}", flush=True)
                print("\n".join(log.read_text().splitlines()[-20:]))

    if args.first_fail and failed:
        print(f"{args.label}: stopped at the first failure")
    if known_failed:
        print(f"known issues: {len(known_failed)} listed tests failed: {', '.join(sorted(known_failed))}")
    print(f"{args.label}: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
