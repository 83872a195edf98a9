#!/usr/bin/env python3
# =============================================================================
# run_faults.py : planted faults against the stereo engine proofs
# =============================================================================
"""Plants each fault below in a copy of the RTL and runs the proof it targets.

The faults are deliberate test bugs. Each is applied to a copy of rtl/ and of
this folder under $SGOF_BUILD/formal_faults/<fault>, never to the files of the
repository. The proof task is run as a bounded check of the given depth, on
jobs without idle clocks or flushes, so that a failure comes with a trace
from reset. A fault of depth 0 is run with the proof's own induction instead,
for a fault that a bounded check reaches only too slowly, and gives no trace.
A fault is caught when SymbiYosys ends with FAIL (bounded) or FAIL or UNKNOWN
(induction) and names a failed assertion. A pass, an error, a time-out, a
patch that does not apply or a missing status counts as a fault that was not
caught, and the script exits non-zero.
"""

import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
BUILD = pathlib.Path(os.environ.get("SGOF_BUILD", ROOT / "build")).resolve() / "formal_faults"

FAULTS = [
    {
        "name": "skew_read_side",
        "what": "skew buffer read at pixel number minus the offset, so the diagonal paths swap neighbours",
        "file": "rtl/sgm/agg/sgof_sgm_agg_upper.sv",
        "old": "skew_addr(read_pixel_i + OffsetPixel, read_slot_i.group)",
        "new": "skew_addr(read_pixel_i - OffsetPixel, read_slot_i.group)",
        "sby": "sgof_sgm_agg.sby",
        "task": "sgm_skew_prove",
        "depth": 48,
    },
    {
        "name": "skew_first_word",
        "what": "row A's group-0 word staged at the pixel number of StageWord instead of the last stage",
        "file": "rtl/sgm/agg/sgof_sgm_agg_upper.sv",
        "old": "pixel_i[Stages], '0",
        "new": "pixel_i[StageWord], '0",
        "sby": "sgof_sgm_agg.sby",
        "task": "sgm_skew_prove",
        "depth": 96,
    },
    {
        "name": "line_read_offset",
        "what": "path RAM read at x instead of x plus the path offset",
        "file": "rtl/sgm/agg/sgof_sgm_agg_upper.sv",
        "old": "line_addr(read_slot_i.x + OffsetX, read_slot_i.group)",
        "new": "line_addr(read_slot_i.x, read_slot_i.group)",
        "sby": "sgof_sgm_agg.sby",
        "task": "sgm_line_prove",
        "depth": 0,
    },
    {
        "name": "line_first_word",
        "what": "row B's group-0 word staged at the x of StageWord instead of the last stage",
        "file": "rtl/sgm/agg/sgof_sgm_agg_upper.sv",
        "old": "line_addr(slot_out.x, '0)",
        "new": "line_addr(slot_word.x, '0)",
        "sby": "sgof_sgm_agg.sby",
        "task": "sgm_line_prove",
        "depth": 72,
    },
    {
        "name": "emit_read_next",
        "what": "a word reads the left result entry after its own",
        "file": "rtl/sgm/select/sgof_sgm_select_row.sv",
        "old": ".raddr_i(emit_q[LeftW-1:0]),",
        "new": ".raddr_i(emit_q[LeftW-1:0] + LeftW'(1)),",
        "sby": "sgof_sgm_select.sby",
        "task": "sgm_order_prove",
        "depth": 0,
    },
]


def plant(fault):
    folder = BUILD / fault["name"]
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(HERE, folder / "dv/sgm/formal", ignore=shutil.ignore_patterns("__pycache__"))

    target = folder / fault["file"]
    text = target.read_text()
    if text.count(fault["old"]) != 1:
        return None, f"patch matches {text.count(fault['old'])} times in {fault['file']}"
    target.write_text(text.replace(fault["old"], fault["new"]))

    # Bounded check from reset instead of induction, on dense jobs
    sby = folder / "dv/sgm/formal" / fault["sby"]
    text = sby.read_text()
    if fault["depth"] == 0:
        return sby, None
    text = re.sub(r"^(\w+: read_slang --top \w+)(?!.*DENSE)", r"\1 -G DENSE=1", text, flags=re.MULTILINE)
    text = re.sub(r"^prove: mode prove$", "prove: mode bmc", text, flags=re.MULTILINE)
    text = re.sub(r"^prove: depth \d+$", f"prove: depth {fault['depth']}", text, flags=re.MULTILINE)
    sby.write_text(text)
    return sby, None


def source_line(sby, location):
    name, line = location.split(":")[:2]
    path = sby.parent / name
    if not path.exists():
        return ""
    lines = path.read_text().splitlines()
    return lines[int(line.split(".")[0]) - 1].strip()


def run(fault, timeout):
    sby, problem = plant(fault)
    if sby is None:
        return "NOT APPLIED", 0.0, [problem]
    workdir = BUILD / f"{fault['name']}_run"
    start = time.time()
    cmd = ["sby", "-f", "-d", str(workdir), sby.name, fault["task"]]
    try:
        result = subprocess.run(cmd, cwd=sby.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
        output = result.stdout
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.time() - start, []
    (BUILD / f"{fault['name']}.log").write_text(output)
    found = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    status = found[-1] if found else "NO STATUS"
    failed = []
    for match in re.finditer(r"failed assertion \S+ at (\S+)(?: step (\d+))?", output):
        location = match.group(1)
        step = f"step {match.group(2)}" if match.group(2) else "induction step"
        entry = f"{step}: {location}  {source_line(sby, location)}"
        if entry not in failed:
            failed.append(entry)
    return status, time.time() - start, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("faults", nargs="*", help="names of the faults to run, all by default")
    args = parser.parse_args()

    BUILD.mkdir(parents=True, exist_ok=True)
    chosen = [fault for fault in FAULTS if not args.faults or fault["name"] in args.faults]
    if not chosen:
        print("faults: no fault of that name")
        return 1

    survived = 0
    for fault in chosen:
        status, seconds, failed = run(fault, args.timeout)
        ended = ("FAIL", "UNKNOWN") if fault["depth"] == 0 else ("FAIL",)
        caught = status in ended and failed and not failed[0].startswith("patch")
        survived += 0 if caught else 1
        print(f"fault {'caught' if caught else 'NOT CAUGHT'} {fault['name']} ({status}, {seconds:.0f} s, "
              f"{fault['task']} {'by induction' if fault['depth'] == 0 else 'to depth ' + str(fault['depth'])}): "
              f"{fault['what']}", flush=True)
        for entry in failed:
            print(f"    {entry}")

    print(f"faults: {len(chosen) - survived} caught, {survived} not caught")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
