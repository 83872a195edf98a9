#!/usr/bin/env python3
# =============================================================================
# flow_error.py : endpoint error of a flow read back from the engine
# =============================================================================
"""Measures the engine's own endpoint error against the float64 model.

The top-level testbench writes the level-0 flow of the last job of a case to
the file named by +flow_dump=<file>: one line per pixel in raster order, 8 hex
digits, (v & 0xFFFF) << 16 | (u & 0xFFFF). This script rebuilds the float64
flow of that job from the case directory (the two level-0 frames in mem.hex
at the bases and strides of the job's descriptor, its ALPHA2 and iteration
counts, and pyr_levels of params.txt) and prints

    flow_error: <scene> mean <m> px max <x> px (targets mean 0.03 max 0.25): PASS|FAIL

Exit status: 0, or 1 on FAIL with --targets, and 2 whenever a file it needs
is missing or cannot be parsed. --model-dump FILE writes the integer model's
expected flow of the same job in the dump format, for checking this script
and the testbench's dump without a simulation.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sgof_float            # noqa: E402
import sgof_model as model   # noqa: E402

MEAN_TARGET = 0.03
MAX_TARGET  = 0.25
HEX_DIGITS  = frozenset("0123456789abcdefABCDEF")


class CaseError(Exception):
    pass


# -----------------------------------------------------------------------------
# Case files
# -----------------------------------------------------------------------------

def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        raise CaseError(f"cannot read {path}: {error.strerror}") from None


def read_params(case):
    params = {}
    path = os.path.join(case, "params.txt")
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        parts = line.split()
        if not parts:
            continue
        if len(parts) != 2:
            raise CaseError(f"{path}:{number}: expected 'key value'")
        params[parts[0]] = parts[1]
    return params


def param_int(params, key):
    if key not in params:
        raise CaseError(f"params.txt has no '{key}'")
    try:
        return int(params[key])
    except ValueError:
        raise CaseError(f"params.txt: '{key}' is not an integer") from None


def parse_hex(text, what):
    if not text or not set(text) <= HEX_DIGITS:
        raise CaseError(f"{what}: '{text}' is not a hex number")
    return int(text, 16)


def read_desc(case, job):
    suffix = "" if job == 0 else f"_{job}"
    path = os.path.join(case, f"desc{suffix}.txt")
    regs = {}
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        parts = line.split()
        if not parts:
            continue
        if len(parts) != 2:
            raise CaseError(f"{path}:{number}: expected '<offset> <value>'")
        regs[parse_hex(parts[0], f"{path}:{number}")] = parse_hex(parts[1], f"{path}:{number}")
    missing = [offset for offset in model.STAGING_OFFSETS if offset not in regs]
    if missing:
        raise CaseError(f"{path} lacks staging register 0x{missing[0]:03x}")
    return regs


def read_hex_lines(path):
    # (address, bytes) per line of a case hex file
    lines = []
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        parts = line.split()
        if not parts:
            continue
        if len(parts) != 2 or len(parts[1]) % 2:
            raise CaseError(f"{path}:{number}: expected '<address> <bytes>'")
        address = parse_hex(parts[0], f"{path}:{number}")
        data = bytes.fromhex(parts[1]) if set(parts[1]) <= HEX_DIGITS else None
        if data is None:
            raise CaseError(f"{path}:{number}: bad data")
        lines.append((address, data))
    return lines


def read_region(lines, base, stride, rows, row_bytes, what):
    # Rows of row_bytes from base + y * stride; later lines overwrite earlier ones
    size = stride * (rows - 1) + row_bytes
    data = bytearray(size)
    seen = bytearray(size)
    for address, chunk in lines:
        low = max(address, base)
        high = min(address + len(chunk), base + size)
        if low < high:
            data[low - base:high - base] = chunk[low - address:high - address]
            seen[low - base:high - base] = b"\x01" * (high - low)
    image = np.frombuffer(bytes(data), dtype=np.uint8)
    known = np.frombuffer(bytes(seen), dtype=np.uint8)
    index = (np.arange(rows)[:, None] * stride + np.arange(row_bytes)[None, :])
    if not np.all(known[index]):
        raise CaseError(f"mem.hex does not hold every byte of the {what}")
    return image[index]


def last_flow_job(case):
    params = read_params(case)
    jobs = param_int(params, "jobs")
    levels = param_int(params, "pyr_levels")
    if jobs < 1:
        raise CaseError("params.txt: the case has no job")
    job = jobs - 1
    suffix = "" if job == 0 else f"_{job}"
    kind = params.get(f"kind{suffix}")
    result = param_int(params, "expect_result" if job == 0 else f"expect_result_{job}")
    if kind != "flow" or result != model.RESULT_DONE:
        raise CaseError(f"the last job of the case (job {job}) is not a flow job expected DONE")
    if not 1 <= levels <= 4:
        raise CaseError(f"params.txt: pyr_levels {levels} is outside 1 to 4")
    return params, job, levels


def load_job(case):
    # Frames, descriptor fields and level count of the last job of the case
    params, job, levels = last_flow_job(case)
    regs = read_desc(case, job)
    desc = model.normalize_desc(regs)
    width, height = desc["width"], desc["height"]
    if (width, height) != (param_int(params, "width"), param_int(params, "height")):
        raise CaseError("the descriptor size differs from width and height of params.txt")
    if width < 1 or height < 1:
        raise CaseError("the frame is empty")
    lines = read_hex_lines(os.path.join(case, "mem.hex"))
    prev = read_region(lines, regs[model.REG_PREV_BASE], regs[model.REG_PREV_STRIDE], height, width,
                       "previous frame")
    new = read_region(lines, regs[model.REG_NEW_BASE], regs[model.REG_NEW_STRIDE], height, width,
                      "new frame")
    return {"scene": params.get("scene", "case"), "job": job, "levels": levels, "regs": regs,
            "desc": desc, "prev": prev, "new": new}


# -----------------------------------------------------------------------------
# Flow files
# -----------------------------------------------------------------------------

def read_dump(path, width, height):
    lines = read_text(path).splitlines()
    while lines and not lines[-1].strip():
        lines.pop()
    if len(lines) != width * height:
        raise CaseError(f"{path} holds {len(lines)} lines, the frame has {width * height} pixels")
    words = np.zeros(width * height, dtype=np.uint32)
    for index, line in enumerate(lines):
        text = line.strip()
        if len(text) != 8 or not set(text) <= HEX_DIGITS:
            raise CaseError(f"{path}:{index + 1}: '{text}' is not 8 hex digits")
        words[index] = int(text, 16)
    return words.reshape(height, width)


def write_dump(path, words):
    with open(path, "w") as handle:
        for word in np.asarray(words, dtype=np.uint32).ravel():
            handle.write(f"{int(word):08x}\n")


def model_words(case, job_data):
    # The integer model's expected level-0 flow of the job, from its expect_flow file
    job = job_data["job"]
    regs = job_data["regs"]
    width, height = job_data["desc"]["width"], job_data["desc"]["height"]
    suffix = "" if job == 0 else f"_{job}"
    lines = read_hex_lines(os.path.join(case, f"expect_flow{suffix}.hex"))
    raw = read_region(lines, regs[model.REG_FLOW_BASE], regs[model.REG_FLOW_STRIDE], height, 4 * width,
                      "expected flow")
    return np.ascontiguousarray(raw).view("<u4").reshape(height, width).astype(np.uint32)


# -----------------------------------------------------------------------------
# Error
# -----------------------------------------------------------------------------

def reference_flow(job_data):
    desc = job_data["desc"]
    return sgof_float.run_job(job_data["prev"], job_data["new"], desc["alpha2"],
                              desc["iters"][:job_data["levels"]], job_data["levels"])


def flow_error(words, ref_u, ref_v):
    u, v = model.split_flow_words(words)
    error = np.hypot(u / sgof_float.FLOW_SCALE - ref_u, v / sgof_float.FLOW_SCALE - ref_v)
    return float(error.mean()), float(error.max())


def main(argv=None):
    parser = argparse.ArgumentParser(description="Endpoint error of an engine flow dump against float64.")
    parser.add_argument("--case", required=True, help="case directory written by gen_case.py")
    parser.add_argument("--flow", help="flow dump of the testbench (+flow_dump=<file>)")
    parser.add_argument("--targets", action="store_true", help="exit 1 when a target is missed")
    parser.add_argument("--model-dump", metavar="FILE",
                        help="write the integer model's expected flow of the case in the dump format")
    args = parser.parse_args(argv)
    if not args.flow and not args.model_dump:
        parser.error("--flow or --model-dump is needed")

    try:
        job_data = load_job(args.case)
        if args.model_dump:
            write_dump(args.model_dump, model_words(args.case, job_data))
            print(f"flow_error: wrote the model flow of job {job_data['job']} to {args.model_dump}")
            if not args.flow:
                return 0
        desc = job_data["desc"]
        words = read_dump(args.flow, desc["width"], desc["height"])
        for level in range(job_data["levels"]):
            if not model.ITERS_MIN <= desc["iters"][level] <= model.ITERS_MAX:
                raise CaseError(f"iteration count of level {level} is {desc['iters'][level]}")
        ref_u, ref_v = reference_flow(job_data)
    except CaseError as error:
        print(f"flow_error: ERROR {error}")
        return 2

    mean, peak = flow_error(words, ref_u, ref_v)
    meets = mean <= MEAN_TARGET and peak <= MAX_TARGET
    print(f"flow_error: {job_data['scene']} mean {mean:.4f} px max {peak:.4f} px "
          f"(targets mean {MEAN_TARGET} max {MAX_TARGET}): {'PASS' if meets else 'FAIL'}")
    return 1 if args.targets and not meets else 0


if __name__ == "__main__":
    sys.exit(main())
