#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the testbenches of tests.txt lists
# =============================================================================
"""Runs the tests named in tests.txt files.

A line is `<name> <top> [-GParam=value ...] [+plusarg ...] [gen=<args>]
[sgmgen=<args>] [post=<args>] [timeout=<seconds>]`, or `<name> py <script> [args ...]` for a Python check. After a
passing simulation, post= runs dv/model/flow_error.py on the case and on the
flow file named by +flow_dump, with the given arguments, and its exit code
decides the test. sgmgen= writes a stereo engine case with
dv/model/sgm/gen_case.py instead of gen=. Tests named in dv/known_issues.txt run and are reported, but
do not fail the run.

With --coverage the models are built with line and cover-point coverage, each
run keeps its coverage.dat, and the runs are recorded for make coverage.
"""

import argparse
import hashlib
import heapq
import itertools
import json
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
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
        test = {"name": tokens[0], "folder": folder, "params": [], "plusargs": [], "gen": None, "post": None,
                "generator": "dv/model/gen_case.py"}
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
                elif token.startswith("sgmgen="):
                    test["gen"] = token[7:].split(",")
                    test["generator"] = "dv/model/sgm/gen_case.py"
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
COVERAGE = [False]
RUNTIME_LOCK = threading.Lock()

# Each cover module and the source file of the module it binds into
COVER_DIR = ROOT / "dv/coverage"
COVER_BINDS = [
    (COVER_DIR / "sgof_cover.sv", "rtl/top/sgof_top.sv"),
    (COVER_DIR / "sgof_cover_burst.sv", "rtl/top/sgof_top.sv"),
    (COVER_DIR / "sgof_cover_seq.sv", "rtl/seq/sgof_seq.sv"),
    (COVER_DIR / "sgof_cover_dma.sv", "rtl/dma/sgof_dma.sv"),
]


# -----------------------------------------------------------------------------
# Sources and parameters
# -----------------------------------------------------------------------------
def read_file_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f"):
            files += read_file_list(ROOT / line[2:].strip())
        elif not line.startswith(("+", "-")):
            files.append(line)
    return files


def package_values():
    values = {}
    package = ROOT / "rtl/pkg/sgof_pkg.sv"
    if package.exists():
        for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;",
                                      package.read_text()):
            values[name] = int(value)
    return values


# Parameter defaults of a top module, where they are plain numbers or package constants
def top_defaults(test):
    constants = package_values()
    for name in read_file_list(test["folder"] / "files.f"):
        path = ROOT / name
        if not path.suffix == ".sv" or not path.exists():
            continue
        text = path.read_text()
        match = re.search(r"^\s*module\s+" + re.escape(test["top"]) + r"\b(.*?)\);", text, re.MULTILINE | re.DOTALL)
        if not match:
            continue
        defaults = {}
        for param, value in re.findall(r"parameter\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*(\w+)",
                                       match.group(1)):
            if value.isdigit():
                defaults[param] = int(value)
            elif value in constants:
                defaults[param] = constants[value]
        return defaults
    return {}


# A -G override equal to the module default builds the same model, so it is
# dropped from the build and its key
def build_params(test):
    defaults = top_defaults(test)
    params = []
    for param in test["params"]:
        name, _, value = param[2:].partition("=")
        if value.isdigit() and defaults.get(name) == int(value):
            continue
        params.append(param)
    return sorted(params)


def build_key(test):
    parts = [str(test["folder"]), test["top"], OPT[0]] + build_params(test)
    if COVERAGE[0]:
        parts.append("coverage")
    digest = hashlib.sha1(" ".join(parts).encode()).hexdigest()[:10]
    return f"{test['folder'].name}_{test['top']}_{digest}"


def build(key, test, jobs, opt):
    out = BUILD / "sim" / key
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
        "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
    ]
    covers = []
    if COVERAGE[0]:
        # A cover module joins every build that holds the module it binds into
        sources = read_file_list(test["folder"] / "files.f")
        covers = [str(path) for path, bound in COVER_BINDS if bound in sources]
        cmd += ["--coverage-line", "--coverage-user"]
    cmd += [
        "--top-module", test["top"], "-Mdir", str(out / "obj"), "-o", "sim",
        "--build-jobs", str(jobs), "-CFLAGS", opt,
        "-f", str(test["folder"] / "files.f"),
    ] + covers + build_params(test)
    start = time.time()
    runtime = runtime_folder()
    (out / "obj").mkdir(exist_ok=True)
    with RUNTIME_LOCK:
        for path in runtime.glob("verilated*"):
            shutil.copy2(path, out / "obj" / path.name)
            # The runtime objects depend on the model makefile, which every build writes anew
            if path.suffix == ".o":
                cmd += ["-MAKEFLAGS", f"--old-file={path.name}"]
    result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    log.write_text(" ".join(cmd) + "\n" + result.stdout)
    ok = result.returncode == 0 and (out / "obj" / "sim").exists()
    if ok:
        keep_runtime(out / "obj", runtime)
    return key, ok, time.time() - start, log


# The Verilator runtime objects depend only on the build options, so the first
# build that makes them gives them to every later build of the same options
def runtime_folder():
    version = subprocess.run(["verilator", "--version"], stdout=subprocess.PIPE, text=True).stdout.strip()
    tag = hashlib.sha1(f"{version} {OPT[0]} {COVERAGE[0]}".encode()).hexdigest()[:10]
    return pathlib.Path(os.environ.get("SGOF_RUNTIME", BUILD / "sim")) / f"runtime_{tag}"


def keep_runtime(obj, runtime):
    with RUNTIME_LOCK:
        if runtime.exists():
            return
        files = sorted(obj.glob("verilated*.o")) + sorted(obj.glob("verilated*.d"))
        if not files:
            return
        # Mutant runs share one runtime folder between processes
        staging = runtime.with_name(f"{runtime.name}.part{os.getpid()}")
        shutil.rmtree(staging, ignore_errors=True)
        staging.mkdir(parents=True)
        for path in files:
            shutil.copy2(path, staging / path.name)
        try:
            staging.rename(runtime)
        except OSError:
            shutil.rmtree(staging, ignore_errors=True)


# Lists may reuse a test name, so runs are kept by list folder and name
def run_id(test):
    return f"{test['folder'].name}/{test['name']}"


def run_folder(test):
    return BUILD / "run" / run_id(test)


def initial_seed(name):
    return int(hashlib.sha1(name.encode()).hexdigest()[:7], 16) + 1


def run(test, key, timeout):
    name = test["name"]
    out = run_folder(test)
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
                gen = [sys.executable, str(ROOT / test["generator"])] + test["gen"] + ["--out", str(case)]
                result = subprocess.run(gen, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                        text=True, timeout=timeout)
                if result.returncode != 0:
                    log.write_text(result.stdout)
                    return name, False, time.time() - start, log, "case generation failed"
                cmd.append(f"+case_dir={case}")
            if test.get("flow_dump"):
                (out / test["flow_dump"]).unlink(missing_ok=True)
            (out / "coverage.dat").unlink(missing_ok=True)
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
        if ok and COVERAGE[0] and not (out / "coverage.dat").exists():
            return name, False, time.time() - start, log, "no coverage data written"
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


# -----------------------------------------------------------------------------
# Coverage record
# -----------------------------------------------------------------------------
def tree_digest():
    digest = hashlib.sha1()
    for folder in ["rtl", "dv"]:
        for path in sorted((ROOT / folder).rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def test_text(test):
    return " ".join([test["top"], OPT[0]] + build_params(test) + test["plusargs"]
                    + [",".join(test["gen"] or [])])


def record_path():
    return BUILD / "coverage" / "runs.json"


# Runs are kept with the digest of the sources they ran on, so that make
# coverage takes only data of the tree as it stands
def write_record(results, digest_start):
    path = record_path()
    path.parent.mkdir(parents=True, exist_ok=True)
    digest_end = tree_digest()
    record = {"opt": OPT[0], "runs": {}}
    if path.exists():
        try:
            record = json.loads(path.read_text())
        except ValueError:
            pass
    if record.get("opt") != OPT[0]:
        record = {"opt": OPT[0], "runs": {}}
    for ident, (test, status) in results.items():
        record["runs"][ident] = {
            "test": test_text(test),
            "status": status,
            "data": str(run_folder(test) / "coverage.dat"),
            "digest": digest_start if digest_start == digest_end else "changed during the run",
        }
    path.write_text(json.dumps(record, indent=1, sort_keys=True) + "\n")


# -----------------------------------------------------------------------------
# Scheduling
# -----------------------------------------------------------------------------
# A build's estimate is its own time plus the longest run it enables, and the
# worker takes the ready item of the longest estimate. Without times of an
# earlier run, builds come first and the larger source lists lead, because the
# top-level models take longest to compile.
def source_bytes(test):
    total = 0
    for name in read_file_list(test["folder"] / "files.f"):
        path = ROOT / name
        if path.is_file():
            total += path.stat().st_size
    return total


def schedule(tests, builds, args, last_times):
    known_runs = {run_id(test): last_times.get(run_id(test), 0.0) for test in tests}
    waiting = {key: [] for key in builds}
    ready = []
    order = itertools.count()

    def offer(kind, item, estimate, size=0):
        heapq.heappush(ready, (-estimate, -size, next(order), kind, item))

    for test in tests:
        if "top" in test:
            waiting[build_key(test)].append(test)
        else:
            offer("run", (test, None), known_runs[run_id(test)])
    for key, test in builds.items():
        longest = max(known_runs[run_id(other)] for other in waiting[key])
        seconds = last_times.get(f"build {key}")
        estimate = float("inf") if seconds is None else seconds + longest
        offer("build", (key, test), estimate, source_bytes(test))

    outcome = {"tests": {}, "builds": {}, "runs": {}, "times": {}, "builds_done": 0.0}
    begin = time.time()
    left = [len(builds) + len(tests)]
    state = threading.Condition()

    def settle_build(key, ok, seconds, log):
        print(f"build {'ok  ' if ok else 'FAIL'} {key} ({seconds:.0f} s)", flush=True)
        outcome["builds"][key] = seconds
        outcome["times"][f"build {key}"] = seconds
        outcome["builds_done"] = max(outcome["builds_done"], time.time() - begin)
        if ok:
            for test in waiting[key]:
                offer("run", (test, key), known_runs[run_id(test)])
            return
        print(log.read_text()[-3000:])
        for test in waiting[key]:
            outcome["tests"][run_id(test)] = ("fail", "build failed", None)
            print(f"FAIL {test['name']} (build failed)", flush=True)
            left[0] -= 1

    def settle_run(test, name, ok, seconds, log, reason):
        outcome["runs"][run_id(test)] = seconds
        outcome["times"][run_id(test)] = seconds
        outcome["tests"][run_id(test)] = ("pass" if ok else "fail", reason, log)
        if ok:
            print(f"pass {name} ({seconds:.0f} s)", flush=True)
        elif name in args.known:
            print(f"FAIL {name} ({reason}, listed known issue) log {os.path.relpath(log, ROOT)}", flush=True)
        else:
            print(f"FAIL {name} ({reason}) log {os.path.relpath(log, ROOT)}", flush=True)
            print("\n".join(log.read_text().splitlines()[-20:]))

    def worker():
        while True:
            with state:
                while not ready and left[0] > 0:
                    state.wait()
                if left[0] == 0:
                    state.notify_all()
                    return
                _, _, _, kind, item = heapq.heappop(ready)
            # An exception in a worker would leave the others waiting, so it fails the item
            if kind == "build":
                key, test = item
                start = time.time()
                try:
                    result = build(key, test, 2, args.opt)
                except Exception as error:
                    log = BUILD / "sim" / key / "build.log"
                    log.parent.mkdir(parents=True, exist_ok=True)
                    log.write_text(f"runner: build raised {error!r}\n")
                    result = (key, False, time.time() - start, log)
                with state:
                    settle_build(*result)
                    left[0] -= 1
                    state.notify_all()
            else:
                test, key = item
                start = time.time()
                try:
                    result = run(test, key, args.timeout)
                except Exception as error:
                    log = run_folder(test) / "run.log"
                    log.parent.mkdir(parents=True, exist_ok=True)
                    log.write_text(f"runner: run raised {error!r}\n")
                    result = (test["name"], False, time.time() - start, log, "runner error")
                with state:
                    settle_run(test, *result)
                    left[0] -= 1
                    state.notify_all()

    workers = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    return outcome


def print_slowest(builds, runs, count=8):
    if builds:
        print(f"slowest builds (of {len(builds)}, {sum(builds.values()):.0f} s in all):")
        for key, seconds in sorted(builds.items(), key=lambda item: -item[1])[:count]:
            print(f"  {seconds:6.0f} s  {key}")
    if runs:
        print(f"slowest tests (of {len(runs)}, {sum(runs.values()):.0f} s in all):")
        for name, seconds in sorted(runs.items(), key=lambda item: -item[1])[:count]:
            print(f"  {seconds:6.0f} s  {name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+", type=pathlib.Path)
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--filter", default="")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--label", default="test")
    parser.add_argument("--first-fail", action="store_true", help="stop at the first failing test")
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the simulation models")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage, keep the data of each run and record the runs")
    parser.add_argument("--lead", action="append", default=[], help="run this test first")
    parser.add_argument("--needs", default="",
                        help="run only the simulations whose build holds this source file")
    args = parser.parse_args()
    OPT[0] = args.opt
    COVERAGE[0] = args.coverage
    digest_start = tree_digest() if args.coverage else None

    tests = []
    for path in args.lists:
        tests += [t for t in parse_list(path.resolve()) if args.filter in t["name"]]
    tests.sort(key=lambda test: test["name"] not in args.lead)
    if args.needs:
        kept = [t for t in tests if "top" in t and args.needs in read_file_list(t["folder"] / "files.f")]
        print(f"{args.label}: {len(tests) - len(kept)} tests left out, their builds do not hold {args.needs}")
        tests = kept
    known = set()
    known_file = ROOT / "dv/known_issues.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    args.known = known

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
                print(f"FAIL {name} ({reason}, listed known issue) log {os.path.relpath(log, ROOT)}", flush=True)
            else:
                failed.append(name)
                print(f"FAIL {name} ({reason}) log {os.path.relpath(log, ROOT)}", flush=True)
                print(f"{args.label}: stopped at the first failure")
                break
        print(f"{args.label}: {len(passed)} passed, {len(failed)} failed")
        return 1 if failed or not tests else 0

    # Builds and runs share one pool of workers
    begin = time.time()
    builds = {}
    for test in tests:
        if "top" in test:
            builds.setdefault(build_key(test), test)
    last_times = {}
    times_file = BUILD / "run" / "times.json"
    if times_file.exists():
        try:
            last_times = json.loads(times_file.read_text())
        except ValueError:
            last_times = {}
    outcome = schedule(tests, builds, args, last_times)

    passed, failed, known_failed = [], [], []
    results = {}
    for test in tests:
        status, reason, log = outcome["tests"][run_id(test)]
        if status == "pass":
            passed.append(test["name"])
        elif status == "fail" and test["name"] in known and reason != "build failed":
            known_failed.append(test["name"])
            status = "known issue"
        else:
            failed.append(test["name"])
            status = "fail"
        results[run_id(test)] = (test, status)
    times_file.parent.mkdir(parents=True, exist_ok=True)
    times_file.write_text(json.dumps({**last_times, **outcome["times"]}, indent=1, sort_keys=True) + "\n")

    if args.coverage:
        write_record({name: item for name, item in results.items() if "top" in item[0]}, digest_start)
    print_slowest(outcome["builds"], outcome["runs"])
    print(f"{args.label}: {len(outcome['builds'])} builds of {sum(outcome['builds'].values()):.0f} s and "
          f"{len(outcome['runs'])} runs of {sum(outcome['runs'].values()):.0f} s, last build done at "
          f"{outcome['builds_done']:.0f} s, {time.time() - begin:.0f} s in all with {args.jobs} jobs")
    if known_failed:
        print(f"known issues: {len(known_failed)} listed tests failed: {', '.join(sorted(known_failed))}")
    print(f"{args.label}: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
