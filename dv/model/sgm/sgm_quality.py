#!/usr/bin/env python3
# =============================================================================
# sgm_quality.py : disparity quality on the fixed stereo scenes
# =============================================================================

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case               # noqa: E402
import sgm_model as model     # noqa: E402
import sgm_scenes as scenes   # noqa: E402

VALID_TARGET = 0.90
BAD_TARGET   = 0.05
MAE_TARGET   = 0.35
BAD_LIMIT    = 1.0

P1     = 10
P2     = 120
LR_EN  = 1
LR_MAX = 1

SETS = {
    "320":  ((320, 200, 64),),
    "1280": ((1280, 800, 64), (1280, 800, 128)),
}


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def measure(words, truth_sixteenths, occluded):
    words = np.asarray(words, dtype=np.int64)
    truth = np.asarray(truth_sixteenths, dtype=np.int64)
    counted = ~np.asarray(occluded, dtype=bool)
    valid = words != model.INVALID_WORD
    used = counted & valid
    error = np.abs(words[used] - truth[used]) / model.SUBPIXEL
    figures = {
        "counted": int(counted.sum()),
        "valid":   int(used.sum()),
        "valid_share": float(used.sum() / counted.sum()) if counted.any() else float("nan"),
        "bad_share":   float(np.mean(error > BAD_LIMIT)) if error.size else float("nan"),
        "mae":         float(error.mean()) if error.size else float("nan"),
    }
    figures["misses"] = misses(figures)
    return figures


def misses(figures):
    # A figure that cannot be formed (nan) is a miss
    found = []
    if not figures["valid_share"] >= VALID_TARGET:
        found.append("valid")
    if not figures["bad_share"] <= BAD_TARGET:
        found.append("bad")
    if not figures["mae"] <= MAE_TARGET:
        found.append("mae")
    return found


def run_scene(name, width, height, ndisp, seed_name=None):
    scene = scenes.get_scene(name, seed_name)
    if scene.kind != "planes":
        raise SystemExit(f"sgm_quality: scene {name} has no ground truth")
    left, right, truth, occluded = scenes.make_pair(scene, width, height, ndisp)
    start = time.perf_counter()
    result = model.run_job(left, right, ndisp, P1, P2, LR_EN, LR_MAX)
    seconds = time.perf_counter() - start
    figures = measure(result["words"], scenes.truth_words(truth), occluded)
    figures["seconds"] = seconds
    return figures


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

HEADER = (f"{'scene':<12} {'size':>9} {'ndisp':>5} {'counted':>8} {'valid %':>8} {'bad %':>7} "
          f"{'mae px':>7} {'model s':>8}  result")


def row(label, width, height, ndisp, figures):
    result = "pass" if not figures["misses"] else "MISS " + ",".join(figures["misses"])
    seconds = f"{figures['seconds']:8.1f}" if "seconds" in figures else f"{'-':>8}"
    return (f"{label:<12} {f'{width}x{height}':>9} {ndisp:>5} {figures['counted']:>8} "
            f"{100 * figures['valid_share']:8.2f} {100 * figures['bad_share']:7.2f} "
            f"{figures['mae']:7.3f} {seconds}  {result}")


def targets_line():
    return (f"targets: valid >= {100 * VALID_TARGET:.0f} %, bad (> {BAD_LIMIT:.0f} px) <= "
            f"{100 * BAD_TARGET:.0f} %, mae <= {MAE_TARGET} px; P1 {P1}, P2 {P2}, LR_MAX {LR_MAX}")


def measure_words(words_path, case_path, job):
    folder = case_path
    if not os.path.exists(os.path.join(folder, "desc.txt")):
        folder = os.path.join(case_path, job)
    desc = gen_case.read_desc(os.path.join(folder, "desc.txt"))
    width, height = desc["width"], desc["height"]
    pixels = width * height
    for name in ("truth.hex", "occluded.hex"):
        if not os.path.exists(os.path.join(folder, name)):
            raise SystemExit(f"sgm_quality: {name} is missing in the case, the scene has no ground truth")
    try:
        words = gen_case.read_hex(words_path, 4)
        truth = gen_case.read_hex(os.path.join(folder, "truth.hex"), 4)
        occluded = gen_case.read_hex(os.path.join(folder, "occluded.hex"), 1)
    except ValueError as error:
        raise SystemExit(f"sgm_quality: {error}") from None
    for label, values in (("words", words), ("truth", truth), ("occluded", occluded)):
        if values.size != pixels:
            raise SystemExit(f"sgm_quality: {label} has {values.size} values, the job has {pixels}")
    return measure(words, truth, occluded), width, height, desc["ndisp"]


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure stereo quality against the ground truth.")
    parser.add_argument("--set", choices=sorted(SETS) + ["all"], default="all",
                        help="frame sizes of the fixed scene set")
    parser.add_argument("--scene", action="append", choices=scenes.QUALITY_SCENES,
                        help="measure only these scenes")
    parser.add_argument("--seed-name", help="seed name in place of each scene's own")
    parser.add_argument("--words", help="engine output, four hex digits a line")
    parser.add_argument("--case", help="case or job folder that holds truth.hex and occluded.hex")
    parser.add_argument("--job", default="job0", help="job folder inside --case")
    args = parser.parse_args(argv)

    print(targets_line())
    print(HEADER)
    if args.words or args.case:
        if not (args.words and args.case):
            parser.error("--words and --case go together")
        figures, width, height, ndisp = measure_words(args.words, args.case, args.job)
        print(row("words", width, height, ndisp, figures))
        failed = 1 if figures["misses"] else 0
    else:
        configs = [config for key in sorted(SETS) if args.set in (key, "all") for config in SETS[key]]
        failed = 0
        for width, height, ndisp in configs:
            for name in args.scene or scenes.QUALITY_SCENES:
                figures = run_scene(name, width, height, ndisp, args.seed_name)
                print(row(name, width, height, ndisp, figures), flush=True)
                failed += 1 if figures["misses"] else 0
    print(f"sgm_quality: {failed} row(s) miss a target" if failed else "sgm_quality: every target met")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
