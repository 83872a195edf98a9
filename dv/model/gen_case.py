#!/usr/bin/env python3
# =============================================================================
# gen_case.py : write one job-sequence test case
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import scenes                # noqa: E402
import sgof_model as model   # noqa: E402

ADDRESS_TOP       = 1 << 32
LINE_BYTES        = 64
PAD_BYTE          = 0xA5
FILL_BYTE         = 0x5A
SPREAD_START      = 0x1000_0000
SPREAD_STEP       = 0x0100_0000
PACKED_START      = 0x0010_0030
SPREAD_SKEW       = (0xF40, 0xE80, 0xFC0, 0xD00, 0xF80, 0xC40, 0xEC0, 0xF00)
DEFAULT_TAG       = 0x5000
DEFAULT_MAX_WIDTH = 1920

COVER_KEYS = ("warp_outside", "grad_extreme", "alpha2_only", "upsample_sat", "t_shift_up", "t_sat",
              "corr_sat", "flow_sat")

BASE_REGS = {
    "prev":     model.REG_PREV_BASE,
    "new":      model.REG_NEW_BASE,
    "prev_pyr": model.REG_PREV_PYR_BASE,
    "new_pyr":  model.REG_NEW_PYR_BASE,
    "flow":     model.REG_FLOW_BASE,
    "work":     model.REG_WORK_BASE,
}

STRIDE_REGS = {
    "prev": model.REG_PREV_STRIDE,
    "new":  model.REG_NEW_STRIDE,
    "flow": model.REG_FLOW_STRIDE,
}


def break_rules():
    rules = ["iters_zero", "iters_over", "width_over", "height_over", "coarse_narrow",
             "coarse_short", "size_zero", "prev_stride_short", "new_stride_short",
             "flow_stride_short"]
    rules += [f"{name}_base_align" for name in BASE_REGS]
    rules += [f"{name}_stride_align" for name in STRIDE_REGS]
    rules += [f"{name}_past_4g" for name in BASE_REGS]
    return rules


# -----------------------------------------------------------------------------
# Hex output
# -----------------------------------------------------------------------------

class HexWriter:
    def __init__(self, path):
        self.handle = open(path, "w")

    def block(self, address, data):
        data = bytes(data)
        for start in range(0, len(data), LINE_BYTES):
            chunk = data[start:start + LINE_BYTES]
            self.handle.write(f"{address + start:08x} {chunk.hex()}\n")

    def rows(self, base, stride, rows, row_bytes, padding=None):
        for y, row in enumerate(rows):
            data = bytes(row)
            if padding is not None and stride > row_bytes:
                data += bytes([padding]) * (stride - row_bytes)
            self.block(base + y * stride, data)

    def close(self):
        self.handle.close()


def image_rows(image):
    return [np.ascontiguousarray(image[y]).astype(np.uint8).tobytes() for y in range(image.shape[0])]


def sample_rows(level):
    # Pyramid level 1 and up: Q8.8 samples, two bytes each, little-endian
    level = np.asarray(level)
    if level.size and (level.min() < 0 or level.max() > model.SAMPLE_MAX):
        raise SystemExit("gen_case: pyramid sample outside 16 bits")
    return [np.ascontiguousarray(level[y]).astype("<u2").tobytes() for y in range(level.shape[0])]


def flow_rows(words):
    return [np.ascontiguousarray(words[y]).astype("<u4").tobytes() for y in range(words.shape[0])]


# -----------------------------------------------------------------------------
# Buffer placement
# -----------------------------------------------------------------------------

class Placer:
    def __init__(self, mode):
        self.mode = mode
        self.cursor = SPREAD_START if mode == "spread" else PACKED_START
        self.count = 0
        self.taken = []

    def place(self, size):
        if self.mode == "spread":
            base = self.cursor + SPREAD_SKEW[self.count % len(SPREAD_SKEW)]
            end = base + size
            self.cursor = (end + SPREAD_STEP - 1) // SPREAD_STEP * SPREAD_STEP
        else:
            base = self.cursor
            self.cursor = base + model.r16(size)
        self.count += 1
        self.taken.append((base, size))
        return base

    def reserve(self, base, size):
        self.taken.append((base, size))
        return base

    def check(self):
        spans = sorted((base, base + size) for base, size in self.taken if size > 0)
        for (_, end), (start, _) in zip(spans, spans[1:]):
            if start < end:
                raise SystemExit("gen_case: buffers overlap, use fewer jobs or a smaller frame")
        if spans and spans[-1][1] > ADDRESS_TOP:
            raise SystemExit("gen_case: buffers do not fit below 2^32")


# -----------------------------------------------------------------------------
# Case building
# -----------------------------------------------------------------------------

def parse_iters(text, levels):
    values = [int(item) for item in text.split(",") if item != ""]
    if not values:
        raise SystemExit("gen_case: --iters needs at least one value")
    out = []
    for level in range(4):
        if level < len(values):
            out.append(values[level])
        elif level < levels:
            out.append(values[-1])
        else:
            out.append(0)
    return out


def iters_register(iters):
    value = 0
    for level, count in enumerate(iters):
        value |= (count & 0x7F) << (8 * level)
    return value


def make_args():
    parser = argparse.ArgumentParser(description="Write a Sungrebe-OF test case.")
    parser.add_argument("scene", nargs="?")
    parser.add_argument("--list", action="store_true", help="print the known scenes")
    parser.add_argument("--out")
    parser.add_argument("--width", type=int)
    parser.add_argument("--height", type=int)
    parser.add_argument("--levels", type=int, help="PYR_LEVELS of the build")
    # Lists take commas or separate words, because the runner splits gen= arguments at commas
    parser.add_argument("--iters", nargs="+", help="iteration counts of levels 0,1,2,3")
    parser.add_argument("--alpha2", type=int)
    parser.add_argument("--seed-name", help="texture seed name")
    parser.add_argument("--noise-seed-name", help="frame noise seed name")
    parser.add_argument("--noise", type=float, help="frame noise sigma in grey levels")
    parser.add_argument("--motion", nargs="+", help="translation tx,ty in pixels")
    parser.add_argument("--angle", type=float, help="rotation in degrees")
    parser.add_argument("--zoom", type=float)
    parser.add_argument("--jobs", type=int, default=1, help="flow jobs in the sequence")
    parser.add_argument("--pyr-first", action="store_true",
                        help="start with a pyramid-only job on the first frame")
    parser.add_argument("--pyramid-only", action="store_true", help="one pyramid-only job")
    parser.add_argument("--placement", choices=["spread", "packed"], default="spread")
    parser.add_argument("--top-buffer", choices=sorted(BASE_REGS),
                        help="place this buffer of the first job to end exactly at 2^32")
    parser.add_argument("--stride-pad", type=int, default=0,
                        help="extra bytes on every frame and flow stride (multiple of 16)")
    parser.add_argument("--break", dest="break_rule", choices=break_rules(),
                        help="make the first job's descriptor break one rule")
    parser.add_argument("--max-width", type=int, default=DEFAULT_MAX_WIDTH,
                        help="MAX_WIDTH assumed by the width check")
    parser.add_argument("--tag", type=lambda text: int(text, 0), default=DEFAULT_TAG)
    parser.add_argument("--no-fill", action="store_true",
                        help="do not preload output buffers with a fill pattern")
    return parser


def apply_break(rule, geometry, levels, max_width):
    scale = 1 << (levels - 1)
    if rule == "width_over":
        geometry["width"] = max_width + 16
    elif rule == "height_over":
        geometry["height"] = model.HEIGHT_MAX + 1
    elif rule == "coarse_narrow":
        geometry["width"] = (model.COARSEST_MIN - 1) * scale
    elif rule == "coarse_short":
        geometry["height"] = (model.COARSEST_MIN - 1) * scale
    elif rule == "size_zero":
        geometry["width"] = 0
        geometry["height"] = 0


def build_case(args):
    scene = scenes.get_scene(args.scene)
    motion = None
    if args.motion:
        motion = tuple(float(item) for item in ",".join(args.motion).split(","))
        if len(motion) != 2:
            raise SystemExit("gen_case: --motion needs two values")
    scene = scenes.with_overrides(scene, width=args.width, height=args.height, levels=args.levels,
                                  alpha2=args.alpha2, texture_seed=args.seed_name,
                                  noise_seed=args.noise_seed_name, noise=args.noise,
                                  translate=motion, angle=args.angle, zoom=args.zoom)
    levels = scene.levels
    if not 1 <= levels <= 4:
        raise SystemExit("gen_case: --levels must be 1 to 4")
    iters = parse_iters(",".join(args.iters) if args.iters else str(scene.iters), levels)
    if args.stride_pad % 16:
        raise SystemExit("gen_case: --stride-pad must be a multiple of 16")

    geometry = {"width": scene.width, "height": scene.height}
    if args.break_rule:
        apply_break(args.break_rule, geometry, levels, args.max_width)
    width, height = geometry["width"], geometry["height"]

    # Job list
    if args.pyramid_only:
        kinds = ["pyramid"]
    else:
        kinds = (["pyramid"] if args.pyr_first else []) + ["flow"] * args.jobs
    if not kinds:
        raise SystemExit("gen_case: the case has no job, use --jobs 1 or more")
    flow_jobs = kinds.count("flow")
    frame_count = max(flow_jobs + 1, 1)

    # Frames
    if width > 0 and height > 0:
        frame_list = scenes.frames(scene, width, height, frame_count)
    else:
        frame_list = [np.zeros((height, width), dtype=np.uint8) for _ in range(frame_count)]

    # Strides and sizes
    frame_stride = model.r16(width) + args.stride_pad
    flow_stride = model.r16(4 * width) + args.stride_pad
    frame_size = frame_stride * height
    pyr_size = model.pyramid_size(width, height, levels) if width and height else 0
    flow_size = flow_stride * height
    work_size = model.work_size(width, height, levels) if width and height else 0

    # Placement, with the buffers of the first job named for --top-buffer
    placer = Placer(args.placement)
    top_buffer = args.top_buffer
    if kinds[0] == "pyramid":
        first_names = {("frame", 0): "new", ("pyr", 0): "new_pyr"}
    else:
        first_names = {("frame", 0): "prev", ("frame", 1): "new", ("pyr", 0): "prev_pyr",
                       ("pyr", 1): "new_pyr", ("flow", 0): "flow", ("work", 0): "work"}

    def place(group, index, size):
        if top_buffer and first_names.get((group, index)) == top_buffer:
            return placer.reserve(ADDRESS_TOP - size if size else ADDRESS_TOP - 16, size)
        return placer.place(size)

    if top_buffer and top_buffer not in first_names.values():
        raise SystemExit("gen_case: --top-buffer names a buffer the first job does not use")
    frame_bases = [place("frame", k, frame_size) for k in range(frame_count)]
    pyr_bases = [place("pyr", k, pyr_size) for k in range(frame_count)]
    flow_bases = [place("flow", k, flow_size) for k in range(flow_jobs)]
    work_base = place("work", 0, work_size) if flow_jobs else 0
    placer.check()

    # Descriptors and expected results
    prev_pyramid = model.build_pyramid(frame_list[0], levels) if width and height else None
    cover = {key: 0 for key in COVER_KEYS}
    jobs = []
    flow_index = 0
    for job_index, kind in enumerate(kinds):
        regs = {offset: 0 for offset in model.STAGING_OFFSETS}
        regs[model.REG_SIZE] = (height << 16) | width
        regs[model.REG_TAG] = ((args.tag + job_index) & 0xFFFF) | ((1 << 16) if kind == "pyramid" else 0)
        if kind == "pyramid":
            frame = flow_index
            regs[model.REG_NEW_BASE] = frame_bases[frame]
            regs[model.REG_NEW_STRIDE] = frame_stride
            regs[model.REG_NEW_PYR_BASE] = pyr_bases[frame]
        else:
            regs[model.REG_PREV_BASE] = frame_bases[flow_index]
            regs[model.REG_PREV_STRIDE] = frame_stride
            regs[model.REG_NEW_BASE] = frame_bases[flow_index + 1]
            regs[model.REG_NEW_STRIDE] = frame_stride
            regs[model.REG_PREV_PYR_BASE] = pyr_bases[flow_index]
            regs[model.REG_NEW_PYR_BASE] = pyr_bases[flow_index + 1]
            regs[model.REG_FLOW_BASE] = flow_bases[flow_index]
            regs[model.REG_FLOW_STRIDE] = flow_stride
            regs[model.REG_WORK_BASE] = work_base
            regs[model.REG_ALPHA2] = scene.alpha2 & model.ALPHA2_MASK
            regs[model.REG_ITERS] = iters_register(iters)

        if job_index == 0 and args.break_rule:
            break_register(args.break_rule, regs, levels, width)

        result, reasons = model.validate(regs, levels, args.max_width)
        if job_index == 0 and args.break_rule and result != model.RESULT_INVALID and kind == "flow":
            raise SystemExit(f"gen_case: rule {args.break_rule} did not make the descriptor invalid")
        if job_index > 0 and jobs and jobs[0]["result"] != model.RESULT_DONE:
            raise SystemExit("gen_case: a sequence needs a valid first job")
        if result == model.RESULT_INVALID and job_index > 0:
            raise SystemExit(f"gen_case: job {job_index} is invalid: {', '.join(reasons)}")

        job = {"kind": kind, "regs": regs, "result": result, "reasons": reasons,
               "flow": None, "new_pyr": None}
        if result == model.RESULT_DONE:
            if kind == "pyramid":
                job["new_pyr"] = model.build_pyramid(frame_list[flow_index], levels)[1:]
            else:
                output = model.run_job(prev_pyramid, frame_list[flow_index + 1], regs, levels, cover)
                job["flow"] = output["flow"]
                job["new_pyr"] = output["new_pyr"]
                prev_pyramid = [frame_list[flow_index + 1]] + output["new_pyr"]
                flow_index += 1
        jobs.append(job)

    preload_pyramid = kinds[0] == "flow"
    layout = {"frame_bases": frame_bases, "pyr_bases": pyr_bases, "flow_bases": flow_bases,
              "work_base": work_base, "frame_stride": frame_stride, "flow_stride": flow_stride,
              "preload_pyramid": preload_pyramid, "cover": cover}
    return scene, levels, iters, width, height, frame_list, jobs, layout


def break_register(rule, regs, levels, width):
    if rule == "iters_zero":
        shift = 8 * (levels - 1)
        regs[model.REG_ITERS] &= ~(0x7F << shift)
    elif rule == "iters_over":
        regs[model.REG_ITERS] = (regs[model.REG_ITERS] & ~0x7F) | (model.ITERS_MAX + 1)
    elif rule in ("prev_stride_short", "new_stride_short"):
        regs[STRIDE_REGS[rule.split("_")[0]]] = (width - 1) // 16 * 16
    elif rule == "flow_stride_short":
        regs[model.REG_FLOW_STRIDE] = (4 * width - 1) // 16 * 16
    elif rule.endswith("_base_align"):
        regs[BASE_REGS[rule[:-len("_base_align")]]] += 8
    elif rule.endswith("_stride_align"):
        regs[STRIDE_REGS[rule[:-len("_stride_align")]]] += 8
    elif rule.endswith("_past_4g"):
        name = rule[:-len("_past_4g")]
        size = model.buffers(regs, levels)[name][1]
        regs[BASE_REGS[name]] = (ADDRESS_TOP - size + 16) & 0xFFFF_FFF0


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------

def suffix(job_index):
    return "" if job_index == 0 else f"_{job_index}"


def write_case(args, scene, levels, iters, width, height, frame_list, jobs, layout):
    out = args.out
    os.makedirs(out, exist_ok=True)
    sizes = model.level_sizes(width, height, levels) if width and height else []

    # Preload
    memory = HexWriter(os.path.join(out, "mem.hex"))
    for base, frame in zip(layout["frame_bases"], frame_list):
        memory.rows(base, layout["frame_stride"], image_rows(frame), width, PAD_BYTE)
    if layout["preload_pyramid"] and sizes:
        pyramid = model.build_pyramid(frame_list[0], levels)
        for level, (offset, stride) in model.pyramid_offsets(width, height, levels).items():
            memory.rows(layout["pyr_bases"][0] + offset, stride, sample_rows(pyramid[level]),
                        model.SAMPLE_BYTES * sizes[level][0], PAD_BYTE)
    if not args.no_fill:
        for job in jobs:
            if job["result"] != model.RESULT_DONE:
                continue
            regs = job["regs"]
            if job["kind"] == "flow":
                memory.block(regs[model.REG_FLOW_BASE],
                             bytes([FILL_BYTE]) * regs[model.REG_FLOW_STRIDE] * height)
            memory.block(regs[model.REG_NEW_PYR_BASE],
                         bytes([FILL_BYTE]) * model.pyramid_size(width, height, levels))
    memory.close()

    # Per-job files
    for job_index, job in enumerate(jobs):
        regs = job["regs"]
        with open(os.path.join(out, f"desc{suffix(job_index)}.txt"), "w") as handle:
            for offset in model.STAGING_OFFSETS:
                handle.write(f"{offset:03x} {regs[offset] & 0xFFFFFFFF:08x}\n")

        flow_file = HexWriter(os.path.join(out, f"expect_flow{suffix(job_index)}.hex"))
        if job["flow"] is not None:
            flow_file.rows(regs[model.REG_FLOW_BASE], regs[model.REG_FLOW_STRIDE],
                           flow_rows(job["flow"]), 4 * width)
        flow_file.close()

        pyr_file = HexWriter(os.path.join(out, f"expect_pyr{suffix(job_index)}.hex"))
        if job["new_pyr"] is not None:
            for level, (offset, stride) in model.pyramid_offsets(width, height, levels).items():
                pyr_file.rows(regs[model.REG_NEW_PYR_BASE] + offset, stride,
                              sample_rows(job["new_pyr"][level - 1]), model.SAMPLE_BYTES * sizes[level][0])
        pyr_file.close()

    # Parameters
    first = jobs[0]
    lines = [
        ("scene", scene.name),
        ("width", width),
        ("height", height),
        ("pyr_levels", levels),
        ("num_stages_any", 1),
        ("jobs", len(jobs)),
        ("expect_result", first["result"]),
    ]
    for job_index, job in enumerate(jobs[1:], start=1):
        lines.append((f"expect_result_{job_index}", job["result"]))
    for job_index, job in enumerate(jobs):
        lines.append((f"kind{suffix(job_index)}", job["kind"]))
    if args.break_rule == "width_over":
        lines += [("max_width_min", 1), ("max_width_max", args.max_width)]
    else:
        lines += [("max_width_min", max(width, 1)), ("max_width_max", 65535)]
    lines += [
        ("alpha2", scene.alpha2),
        ("iters", ",".join(str(count) for count in iters)),
        ("pixels", width * height),
        ("texture_seed", scene.texture_seed),
        ("noise_seed", scene.noise_seed),
        ("noise", scene.noise),
        ("placement", args.placement),
        ("top_buffer", args.top_buffer or "none"),
        ("break", args.break_rule or "none"),
    ]
    lines += [(f"cover_{key}", layout["cover"].get(key, 0)) for key in COVER_KEYS]
    if first["reasons"]:
        lines.append(("invalid_reason", "; ".join(first["reasons"]).replace(" ", "_")))
    with open(os.path.join(out, "params.txt"), "w") as handle:
        for key, value in lines:
            handle.write(f"{key} {value}\n")


def main(argv=None):
    parser = make_args()
    args = parser.parse_args(argv)
    if args.list:
        width = max(len(name) for name in scenes.SCENES)
        for name, scene in scenes.SCENES.items():
            print(f"{name:<{width}}  {scene.width}x{scene.height}  {scene.note}")
        return 0
    if not args.scene or not args.out:
        parser.error("a scene and --out are needed")
    case = build_case(args)
    write_case(args, *case)
    return 0


if __name__ == "__main__":
    sys.exit(main())
