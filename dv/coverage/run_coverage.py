#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : line, branch and cover-point coverage of the test suite
# =============================================================================
"""Checks line coverage, branch-arm coverage and the cover points of
dv/coverage over the simulation tests of the given lists.

The data comes from the coverage builds of make test, which records each run
with the digest of rtl/ and dv/ it ran on. A test without a run on the tree
as it stands is built and run here.

Only the shipped RTL counts: the files that rtl/sgof.f names, less the
checkers. With --list rtl/sgm.f the stereo engine's files count instead, and
only the cover points and exclusions of those files are checked. Points of
excluded source lines are listed in exclusions.txt with their reasons. The
run ends with `coverage: N passed, M failed`, counting the two threshold
checks, every cover point and the test runs.
"""

import argparse
import collections
import concurrent.futures as futures
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

COVER_DIR = run_tests.COVER_DIR
EXCLUSIONS = COVER_DIR / "exclusions.txt"

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Comments of Verilator 5.052 coverage points. A line point is a statement
# block or one arm of an if, else or case. A branch point is an arm of a
# conditional operator or of an if without an else.
LINE_BLOCK = {"block"}
LINE_ARMS = {"if", "elsif", "else", "case"}
BRANCH_ARMS = {"if", "else", "cond_then", "cond_else"}


# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
FILE_LIST = [ROOT / "rtl/sgof.f"]


def shipped_files():
    return sorted(name for name in run_tests.read_file_list(FILE_LIST[0])
                  if name.startswith("rtl/") and not name.endswith("_chk.sv"))


def cover_files():
    listed = set(run_tests.read_file_list(FILE_LIST[0]))
    return [path for path, bound in run_tests.COVER_BINDS if bound in listed]


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------
def recorded_runs(tests, opt):
    """Splits the tests into runs recorded on the tree as it stands and the rest."""
    path = run_tests.record_path()
    try:
        record = json.loads(path.read_text()) if path.exists() else {}
    except ValueError:
        record = {}
    if record.get("opt") != opt:
        return {}, tests
    digest = run_tests.tree_digest()
    taken, missing = {}, []
    for test in tests:
        entry = record.get("runs", {}).get(run_tests.run_id(test))
        if (entry is None or entry.get("digest") != digest or entry.get("test") != run_tests.test_text(test)
                or (entry.get("status") == "pass" and not pathlib.Path(entry.get("data", "")).exists())):
            missing.append(test)
        else:
            taken[run_tests.run_id(test)] = entry
    return taken, missing


def run_missing(tests, jobs, timeout):
    """Builds and runs the tests here, and records the runs as make test does."""
    digest = run_tests.tree_digest()
    builds = {}
    for test in tests:
        builds.setdefault(run_tests.build_key(test), test)
    failed_builds = set()
    with futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for key, ok, seconds, log in pool.map(lambda item: run_tests.build(item[0], item[1], 2, run_tests.OPT[0]),
                                              builds.items()):
            print(f"build {'ok  ' if ok else 'FAIL'} {key} ({seconds:.0f} s)", flush=True)
            if not ok:
                failed_builds.add(key)
                print(log.read_text()[-3000:])
    results = {}
    with futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        jobs_by_name = {}
        for test in tests:
            if run_tests.build_key(test) in failed_builds:
                results[run_tests.run_id(test)] = (test, "fail")
                print(f"FAIL {test['name']} (build failed)", flush=True)
                continue
            # The endpoint-error step reads no RTL, so it is left out here
            jobs_by_name[run_tests.run_id(test)] = (pool.submit(run_tests.run, dict(test, post=None),
                                                      run_tests.build_key(test), timeout), test)
        for job, test in jobs_by_name.values():
            name, ok, seconds, log, reason = job.result()
            results[run_tests.run_id(test)] = (test, "pass" if ok else "fail")
            print(f"{'pass' if ok else 'FAIL'} {name} ({seconds:.0f} s){'' if ok else f' {reason} log {log}'}",
                  flush=True)
    run_tests.write_record(results, digest)
    return {ident: {"status": status, "data": str(run_tests.run_folder(test) / "coverage.dat")}
            for ident, (test, status) in results.items()}


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
class ParseError(Exception):
    pass


def parse_data(path):
    """Yields (fields, count) for every point of a Verilator coverage file."""
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ParseError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        if not line.startswith("C '") or line.count("'") != 2:
            raise ParseError(f"{path}:{number}: cannot parse {line[:80]!r}")
        _, key, count = line.split("'")
        fields = {}
        for item in key.split("\x01")[1:]:
            if "\x02" not in item:
                raise ParseError(f"{path}:{number}: field without a value")
            name, value = item.split("\x02", 1)
            fields[name] = value
        for name in ("f", "l", "t", "o"):
            if name not in fields:
                raise ParseError(f"{path}:{number}: point without field {name}")
        try:
            yield fields, int(count.strip())
        except ValueError as error:
            raise ParseError(f"{path}:{number}: count {count!r}") from error


def read_exclusions():
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            raise ParseError(f"{EXCLUSIONS.name}:{number}: want `file | source line | reason`")
        rows.append({"file": parts[0], "text": parts[1], "reason": parts[2], "used": 0})
    return rows


def source_line(cache, file, number):
    if file not in cache:
        cache[file] = (ROOT / file).read_text().splitlines()
    lines = cache[file]
    return lines[number - 1].strip() if 0 < number <= len(lines) else None


def cover_names():
    names = []
    files = cover_files()
    if not files:
        return names
    for path in files:
        code = re.sub(r"//.*", "", path.read_text())
        names += re.findall(r"(\w+)\s*:\s*cover\s+property", code)
    if not names:
        raise ParseError("no cover property found in dv/coverage")
    return names


def analyse(merged, report):
    shipped = set(shipped_files())
    exclusions = read_exclusions()
    # A function header excludes the whole function, through its endfunction
    for rule in exclusions:
        rule["span"] = range(0)
        if rule["text"].startswith("function "):
            lines = [line.strip() for line in (ROOT / rule["file"]).read_text().splitlines()]
            if rule["text"] in lines:
                start = lines.index(rule["text"]) + 1
                end = next((n for n in range(start, len(lines) + 1) if lines[n - 1] == "endfunction"), start)
                rule["span"] = range(start, end + 1)
    texts = {}
    line_hits = collections.defaultdict(int)
    arms = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    excluded_points = 0

    for fields, count in parse_data(merged):
        file = os.path.relpath(os.path.join(ROOT, fields["f"]), ROOT)
        kind, comment = fields["t"], fields["o"]
        if pathlib.Path(ROOT / file).resolve().parent == COVER_DIR:
            if kind != "user":
                continue
            covers[comment] += count
            continue
        if file not in shipped:
            continue
        number = int(fields["l"])
        text = source_line(texts, file, number)
        if text is None:
            raise ParseError(f"{file}:{number}: point past the end of the file")
        rule = next((row for row in exclusions if row["file"] == file
                     and (row["text"] == text or number in row["span"])), None)
        if rule is not None:
            rule["used"] += 1
            excluded_points += 1
            continue
        column = fields.get("n", "")
        if kind == "line" and comment in LINE_BLOCK | LINE_ARMS:
            if comment in LINE_ARMS:
                arms[(file, number, column, kind, comment)] += count
            spans = fields.get("S", str(number))
            for span in spans.split(","):
                low, _, high = span.partition("-")
                for line in range(int(low), int(high or low) + 1):
                    line_hits[(file, line)] += count
        elif kind == "branch" and comment in BRANCH_ARMS:
            arms[(file, number, column, kind, comment)] += count
        elif kind == "user":
            raise ParseError(f"{file}:{number}: cover point {comment} outside dv/coverage")
        else:
            raise ParseError(f"{file}:{number}: unknown point type {kind} comment {comment}")

    # Points on excluded lines may also be named by a block span
    for rule in exclusions:
        for key in [key for key in line_hits if key[0] == rule["file"]]:
            if source_line(texts, key[0], key[1]) == rule["text"] or key[1] in rule["span"]:
                del line_hits[key]

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in line_hits.items():
        per_file[file][0] += 1
        per_file[file][1] += count > 0
    for (file, *_), count in arms.items():
        per_file[file][2] += 1
        per_file[file][3] += count > 0

    lines_total = sum(row[0] for row in per_file.values())
    lines_hit = sum(row[1] for row in per_file.values())
    arms_total = sum(row[2] for row in per_file.values())
    arms_hit = sum(row[3] for row in per_file.values())

    with report.open("w") as handle:
        handle.write(f"{'file':40s} {'lines':>14s} {'branch arms':>14s}\n")
        for file in sorted(per_file):
            total, hit, arm_total, arm_hit = per_file[file]
            handle.write(f"{file:40s} {hit:6d}/{total:<7d} {arm_hit:6d}/{arm_total:<7d}\n")
        handle.write("\nLines never run\n")
        for (file, line), count in sorted(line_hits.items()):
            if count == 0:
                handle.write(f"{file}:{line}: {source_line(texts, file, line)}\n")
        handle.write("\nBranch arms never taken\n")
        for (file, line, column, kind, comment), count in sorted(arms.items()):
            if count == 0:
                handle.write(f"{file}:{line}:{column} {kind} {comment}: {source_line(texts, file, line)}\n")
        handle.write("\nCover points\n")
        for name in sorted(covers):
            handle.write(f"{name:40s} {covers[name]}\n")

    # Packages, interfaces and modules of instances and continuous assignments
    # alone hold no statements
    modules = {file for file in shipped
               if re.search(r"^module\b", (ROOT / file).read_text(), re.MULTILINE)
               and re.search(r"^\s*(always\w*|function|task)\b", (ROOT / file).read_text(), re.MULTILINE)}
    missing_files = sorted(modules - set(per_file))
    return {
        "lines": (lines_hit, lines_total),
        "arms": (arms_hit, arms_total),
        "covers": covers,
        "exclusions": exclusions,
        "excluded_points": excluded_points,
        "missing_files": missing_files,
    }


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+", type=pathlib.Path)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--opt", default="-O0")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--filter", default="")
    parser.add_argument("--analyse-only", action="store_true", help="reuse the merged data of the last run")
    parser.add_argument("--list", type=pathlib.Path, default=pathlib.Path("rtl/sgof.f"),
                        help="file list whose RTL counts, less the checkers")
    args = parser.parse_args()
    FILE_LIST[0] = args.list if args.list.is_absolute() else ROOT / args.list

    run_tests.OPT[0] = args.opt
    run_tests.COVERAGE[0] = True
    out = run_tests.BUILD / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    start = time.time()
    passed = failed = 0
    checks = []

    if not args.analyse_only:
        # Data of a changing tree would mix source versions in one report
        digest = run_tests.tree_digest()
        tests = []
        for path in args.lists:
            tests += [t for t in run_tests.parse_list(path.resolve()) if "top" in t and args.filter in t["name"]]
        known = set()
        known_file = ROOT / "dv/known_issues.txt"
        if known_file.exists():
            known = {line.split()[0] for line in known_file.read_text().splitlines()
                     if line.strip() and not line.startswith("#")}

        runs, missing = recorded_runs(tests, args.opt)
        print(f"coverage: {len(runs)} runs of make test on this tree taken, {len(missing)} tests to run here",
              flush=True)
        if missing:
            runs.update(run_missing(missing, args.jobs, args.timeout))

        data_files = []
        test_failures = []
        for test in tests:
            entry = runs.get(run_tests.run_id(test), {"status": "not run"})
            if entry["status"] == "pass":
                data_files.append(pathlib.Path(entry["data"]))
            elif test["name"] in known:
                print(f"FAIL {test['name']} ({entry['status']}, listed known issue, its data left out)", flush=True)
            else:
                test_failures.append(test["name"])
                print(f"FAIL {test['name']} ({entry['status']})", flush=True)
        checks.append(("test runs", not test_failures and bool(data_files),
                       f"{len(data_files)} runs with data, {len(test_failures)} failed"))
        checks.append(("unchanged sources", digest == run_tests.tree_digest(),
                       "rtl/ and dv/ read at the start and at the end of the run"))

        merged.unlink(missing_ok=True)
        if data_files:
            listing = out / "data_files.txt"
            listing.write_text("\n".join(str(path) for path in sorted(data_files)) + "\n")
            result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data_files],
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            (out / "merge.log").write_text(result.stdout)
            if result.returncode != 0:
                print(result.stdout[-2000:])

    if not merged.exists():
        checks.append(("merged data", False, "no merged coverage data"))
    else:
        annotate = out / "annotated"
        shutil.rmtree(annotate, ignore_errors=True)
        subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1",
                        "--annotate-points", str(merged)], stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        try:
            result = analyse(merged, out / "report.txt")
        except (ParseError, OSError) as error:
            checks.append(("coverage data", False, f"parse problem: {error}"))
            result = None
        if result is not None:
            hit, total = result["lines"]
            percent = 100.0 * hit / total if total else 0.0
            checks.append(("lines", total > 0 and percent >= LINE_TARGET,
                           f"{percent:.2f}% ({hit}/{total}), target {LINE_TARGET:.0f}%"))
            hit, total = result["arms"]
            percent = 100.0 * hit / total if total else 0.0
            checks.append(("branch arms", total > 0 and percent >= BRANCH_TARGET,
                           f"{percent:.2f}% ({hit}/{total}), target {BRANCH_TARGET:.0f}%"))
            shipped = set(shipped_files())
            for rule in result["exclusions"]:
                if rule["file"] not in shipped:
                    continue
                path = ROOT / rule["file"]
                lines = path.read_text().splitlines() if path.exists() else []
                matches = sum(1 for line in lines if line.strip() == rule["text"])
                if matches != 1:
                    checks.append((f"exclusion {rule['file']}", False,
                                   f"names {matches} lines instead of one: {rule['text']}"))
                if rule["used"] == 0:
                    checks.append((f"exclusion {rule['file']}", False,
                                   f"matches no point: {rule['text']}"))
            for file in result["missing_files"]:
                checks.append((f"file {file}", False, "no coverage point from any run"))
            for name in cover_names():
                count = result["covers"].get(name)
                checks.append((f"cover {name}", bool(count),
                               "not compiled into any run" if count is None else f"hit {count} times"))
            print(f"coverage: {result['excluded_points']} points on "
                  f"{sum(1 for rule in result['exclusions'] if rule['used'])} excluded lines left out")

    for name, ok, text in checks:
        print(f"{'pass' if ok else 'FAIL'} {name}: {text}")
        passed += ok
        failed += not ok
    print(f"coverage: report {out / 'report.txt'}, run time {time.time() - start:.0f} s")
    print(f"coverage: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
