#!/usr/bin/env python3
# =============================================================================
# gen_case.py : write a stereo engine test case folder
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sgm_model as model     # noqa: E402
import sgm_scenes as scenes   # noqa: E402

ADDRESS_TOP   = 1 << 32
ALIGN         = 16
SPREAD_START  = 0x1000_0000
SPREAD_STEP   = 0x0100_0000
SPREAD_SKEW   = (0xF40, 0x0E80, 0x0FC0, 0x0D00, 0x0F80, 0x0C40, 0x0EC0, 0x0F00, 0x0010)
DEFAULT_TAG   = 0x5300
HEIGHT_MIN    = 8
HEIGHT_MAX    = 4095
JOB_SEPARATOR = "--next"

DESC_KEYS = ("width", "height", "ndisp", "p1", "p2", "lr_en", "lr_max", "left_base", "left_stride",
             "right_base", "right_stride", "out_base", "out_stride", "tag")
HEX_KEYS = {"left_base", "left_stride", "right_base", "right_stride", "out_base", "out_stride", "tag"}


# -----------------------------------------------------------------------------
# Hex files
# -----------------------------------------------------------------------------

HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def hex_text(values, digits):
    values = np.asarray(values, dtype=np.int64).ravel()
    if values.size and (values.min() < 0 or values.max() >= 1 << (4 * digits)):
        raise ValueError(f"value outside {digits} hex digits")
    chars = np.empty((values.size, digits + 1), dtype=np.uint8)
    for i in range(digits):
        chars[:, i] = HEX_DIGITS[(values >> (4 * (digits - 1 - i))) & 0xF]
    chars[:, digits] = ord("\n")
    return chars.tobytes()


def write_hex(path, values, digits):
    with open(path, "wb") as handle:
        handle.write(hex_text(values, digits))


def read_hex(path, digits=None):
    values = []
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            text = line.split("//")[0].strip()
            if not text:
                continue
            if digits is not None and len(text) != digits:
                raise ValueError(f"{path}:{number}: expected {digits} hex digits, got {text!r}")
            try:
                values.append(int(text, 16))
            except ValueError:
                raise ValueError(f"{path}:{number}: cannot parse {text!r}") from None
    return np.array(values, dtype=np.int64)


def read_desc(path):
    desc = {}
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                raise ValueError(f"{path}:{number}: cannot parse {line.strip()!r}")
            desc[fields[0]] = int(fields[1], 0)
    missing = [key for key in DESC_KEYS if key not in desc]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return desc


# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

def job_parser():
    parser = argparse.ArgumentParser(
        prog="gen_case.py",
        description="Write a stereo engine case folder. Jobs are separated by --next.")
    parser.add_argument("--out", help="case folder")
    parser.add_argument("--list", action="store_true", help="print the known scenes")
    parser.add_argument("--scene", default="plane")
    parser.add_argument("--width", type=int, default=64)
    parser.add_argument("--height", type=int, default=16)
    parser.add_argument("--ndisp", type=int, default=32)
    parser.add_argument("--p1", type=int, default=10)
    parser.add_argument("--p2", type=int, default=120)
    parser.add_argument("--lr-max", type=int, default=1)
    parser.add_argument("--no-lr", action="store_true", help="disable the left-right check")
    parser.add_argument("--seed-name", help="seed name in place of the scene's own")
    parser.add_argument("--stride-pad", type=int, default=0,
                        help="extra bytes on every stride, a multiple of 16")
    parser.add_argument("--tag", type=lambda text: int(text, 0), help="job tag, 16 bits")
    parser.add_argument("--dumps", action="store_true", help="write costs.hex and sums.hex")
    parser.add_argument("--max-width", type=int, default=1280, help="MAX_WIDTH of the build")
    parser.add_argument("--max-disp", type=int, default=model.DISP_MAX, help="MAX_DISP of the build")
    return parser


def split_jobs(argv):
    jobs = [[]]
    for token in argv:
        if token == JOB_SEPARATOR:
            jobs.append([])
        else:
            jobs[-1].append(token)
    return jobs


def check_job(args):
    problems = []
    if args.ndisp % model.LANES or not model.DISP_MIN <= args.ndisp <= args.max_disp:
        problems.append(f"NDISP {args.ndisp} is not a multiple of 16 from 32 to {args.max_disp}")
    if not args.ndisp <= args.width <= args.max_width:
        problems.append(f"width {args.width} is outside NDISP to {args.max_width}")
    if not HEIGHT_MIN <= args.height <= HEIGHT_MAX:
        problems.append(f"height {args.height} is outside {HEIGHT_MIN} to {HEIGHT_MAX}")
    if not 1 <= args.p1 <= args.p2 <= model.PENALTY_MAX:
        problems.append(f"P1 {args.p1}, P2 {args.p2} break 1 <= P1 <= P2 <= 127")
    if not 0 <= args.lr_max <= model.LR_MAX_TOP:
        problems.append(f"LR_MAX {args.lr_max} is outside 0 to 3")
    if args.stride_pad < 0 or args.stride_pad % ALIGN:
        problems.append(f"stride pad {args.stride_pad} is not a multiple of 16")
    if args.tag is not None and not 0 <= args.tag <= 0xFFFF:
        problems.append(f"tag {args.tag:#x} is wider than 16 bits")
    return problems


# -----------------------------------------------------------------------------
# Buffer placement
# -----------------------------------------------------------------------------

class Placer:
    def __init__(self):
        self.cursor = SPREAD_START
        self.count = 0

    def place(self, size):
        base = self.cursor + SPREAD_SKEW[self.count % len(SPREAD_SKEW)]
        self.count += 1
        end = base + size
        if end > ADDRESS_TOP:
            raise SystemExit("gen_case: buffers do not fit below 2^32, use fewer or smaller jobs")
        self.cursor = (end + SPREAD_STEP - 1) // SPREAD_STEP * SPREAD_STEP
        return base


def round_up(value):
    return (value + ALIGN - 1) // ALIGN * ALIGN


# -----------------------------------------------------------------------------
# Case building
# -----------------------------------------------------------------------------

def build_job(args, index, placer):
    scene = scenes.get_scene(args.scene, args.seed_name)
    left, right, truth, occluded = scenes.make_pair(scene, args.width, args.height, args.ndisp)
    lr_en = 0 if args.no_lr else 1
    result = model.run_job(left, right, args.ndisp, args.p1, args.p2, lr_en, args.lr_max,
                           max_disp=args.max_disp)

    frame_stride = round_up(args.width) + args.stride_pad
    out_stride = round_up(2 * args.width) + args.stride_pad
    desc = {
        "width":        args.width,
        "height":       args.height,
        "ndisp":        args.ndisp,
        "p1":           args.p1,
        "p2":           args.p2,
        "lr_en":        lr_en,
        "lr_max":       args.lr_max,
        "left_base":    placer.place(frame_stride * args.height),
        "left_stride":  frame_stride,
        "right_base":   placer.place(frame_stride * args.height),
        "right_stride": frame_stride,
        "out_base":     placer.place(out_stride * args.height),
        "out_stride":   out_stride,
        "tag":          (DEFAULT_TAG + index) & 0xFFFF if args.tag is None else args.tag,
    }
    return {"desc": desc, "left": left, "right": right, "truth": truth, "occluded": occluded,
            "result": result, "dumps": args.dumps}


def write_job(folder, job):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "desc.txt"), "w") as handle:
        for key in DESC_KEYS:
            value = job["desc"][key]
            handle.write(f"{key} {value:#x}\n" if key in HEX_KEYS else f"{key} {value}\n")
    write_hex(os.path.join(folder, "left.hex"), job["left"], 2)
    write_hex(os.path.join(folder, "right.hex"), job["right"], 2)
    write_hex(os.path.join(folder, "expected.hex"), job["result"]["words"], 4)
    if job["dumps"]:
        write_hex(os.path.join(folder, "costs.hex"), job["result"]["cost"], 2)
        write_hex(os.path.join(folder, "sums.hex"), job["result"]["sums"], 3)
    if job["truth"] is not None:
        write_hex(os.path.join(folder, "truth.hex"), scenes.truth_words(job["truth"]), 4)
        write_hex(os.path.join(folder, "occluded.hex"), job["occluded"].astype(np.int64), 1)


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    parser = job_parser()
    parsed = [parser.parse_args(chunk) for chunk in split_jobs(argv)]

    if any(args.list for args in parsed):
        width = max(len(name) for name in scenes.SCENES)
        for name, scene in scenes.SCENES.items():
            print(f"{name:<{width}}  {scene.note}")
        return 0

    outs = [args.out for args in parsed if args.out]
    if len(outs) != 1:
        parser.error("give --out exactly once")
    out = outs[0]

    placer = Placer()
    jobs = []
    for index, args in enumerate(parsed):
        problems = check_job(args)
        if problems:
            raise SystemExit(f"gen_case: job {index}: " + "; ".join(problems))
        jobs.append(build_job(args, index, placer))

    os.makedirs(out, exist_ok=True)
    names = [f"job{index}" for index in range(len(jobs))]
    for name, job in zip(names, jobs):
        write_job(os.path.join(out, name), job)
    with open(os.path.join(out, "jobs.txt"), "w") as handle:
        handle.write("".join(f"{name}\n" for name in names))
    return 0


if __name__ == "__main__":
    sys.exit(main())
