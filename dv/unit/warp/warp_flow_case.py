#!/usr/bin/env python3
# =============================================================================
# warp_flow_case.py : coarse flow of model scenes, warp cycle runs
# =============================================================================
"""Runs the bit-exact model on a scene and drives the warp testbench with the
coarse flow that each level's first pass receives.

The flow files are generated into the build folder at every run and are not
kept in the repository. Each level is one simulation at 100-cycle fill
latency. The script prints the figures of every level and fails when a
simulation fails or when --max-cpp is given and a level exceeds it.
"""

import argparse
import os
import pathlib
import re
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))

import scenes  # noqa: E402
import sgof_model as model  # noqa: E402


def level_flows(scene_name, width, height, levels, iters):
    # Flow of every level as the model computes it, coarsest first
    scene = scenes.with_overrides(scenes.get_scene(scene_name), width=width, height=height, levels=levels)
    frames = scenes.frames(scene, width, height, 2)
    prev_pyr = model.build_pyramid(frames[0], levels)
    new_pyr = model.build_pyramid(frames[1], levels)
    flows = {}
    u = v = None
    for level in range(levels - 1, -1, -1):
        i1 = model.level_samples(prev_pyr, level)
        i2 = model.level_samples(new_pyr, level)
        level_height, level_width = i2.shape
        if u is None:
            wu = np.zeros((level_height, level_width), dtype=np.int64)
            wv = np.zeros_like(wu)
        else:
            wu, wv = model.upsample(u, v, level_width, level_height)
        u, v, _ = model.run_level(i1, i2, wu, wv, scene.alpha2, iters)
        flows[level] = (u, v)
    return flows


def row_spread(u, v, width, height):
    # Spread of the sample rows ya over every 64-pixel output span, as warp runs
    wu, wv = model.upsample(u, v, width, height)
    big_y = np.arange(height)[:, None] * 128 + wv
    ya = np.clip(big_y >> 7, 0, height - 1)
    spans = []
    for left in range(0, width, 64):
        part = ya[:, left:left + 64]
        spans.append(part.max(axis=1) - part.min(axis=1))
    spread = np.concatenate(spans)
    return float(spread.mean()), int(np.percentile(spread, 99)), int(spread.max())


def build_sim(build, max_width):
    out = build / "sim" / f"warp_flow_{max_width}"
    out.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "--x-assign", "unique", "--x-initial", "unique", "--top-module", "tb_sgof_warp",
           "-Mdir", str(out / "obj"), "-o", "sim", "--build-jobs", "2", "-CFLAGS", "-O1",
           "-f", "dv/unit/warp/files.f", f"-GMAX_WIDTH={max_width}"]
    result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (out / "build.log").write_text(result.stdout)
    if result.returncode != 0:
        raise SystemExit(f"warp_flow_case: build failed, see {out / 'build.log'}")
    return out / "obj" / "sim"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scene", required=True)
    parser.add_argument("--width", type=int, default=1280)
    parser.add_argument("--height", type=int, default=800)
    parser.add_argument("--levels", type=int, default=3)
    parser.add_argument("--iters", type=int, default=16)
    parser.add_argument("--latency", type=int, default=100)
    parser.add_argument("--max-cpp", type=float, help="fail when a level takes more cycles per pixel")
    args = parser.parse_args()

    build = pathlib.Path(os.environ.get("SGOF_BUILD", ROOT / "build")).resolve()
    work = build / "run" / f"warp_flow_{args.scene}"
    work.mkdir(parents=True, exist_ok=True)
    flows = level_flows(args.scene, args.width, args.height, args.levels, args.iters)
    sizes = model.level_sizes(args.width, args.height, args.levels)
    sim = build_sim(build, args.width)

    failed = False
    total = 0
    for level in range(args.levels - 1, -1, -1):
        width, height = sizes[level]
        plusargs = [f"+test=file", f"+level={level}", f"+width={width}", f"+height={height}",
                    f"+latency={args.latency}", "+measure", f"+seed_name=warp_flow_{args.scene}"]
        spread = "none"
        if level + 1 < args.levels:
            u, v = flows[level + 1]
            words = model.flow_words(u, v).reshape(-1)
            path = work / f"coarse_level{level}.hex"
            path.write_text("".join(f"{int(word):08x}\n" for word in words))
            plusargs.append(f"+flow_file={path}")
            mean, p99, top = row_spread(u, v, width, height)
            spread = f"mean {mean:.2f} p99 {p99} max {top}"
        cmd = [str(sim)] + plusargs + ["+verilator+rand+reset+2", "+verilator+seed+7"]
        result = subprocess.run(cmd, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        (work / f"level{level}.log").write_text(result.stdout)
        lines = result.stdout.splitlines()
        ok = result.returncode == 0 and "TB PASS" in lines
        stats = [line for line in lines if line.startswith("warp stats") or line.startswith("figure")]
        print(f"{args.scene} level {level} ({width}x{height}): {'pass' if ok else 'FAIL'}, "
              f"sample row spread per 64-pixel span: {spread}")
        for line in stats:
            print("  " + line)
        if not ok:
            failed = True
            print("\n".join(lines[-10:]))
            continue
        match = re.search(r"warp_cycles_per_pixel ([0-9.]+)", result.stdout)
        cycles = re.search(r"(\d+) cycles$", next(line for line in lines if "checked" in line))
        total += int(cycles.group(1))
        if args.max_cpp is not None and float(match.group(1)) > args.max_cpp:
            print(f"  level {level} exceeds {args.max_cpp} cycles per pixel")
            failed = True
    print(f"{args.scene}: first-pass warp cycles over all levels {total}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
