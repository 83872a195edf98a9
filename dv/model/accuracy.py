#!/usr/bin/env python3
# =============================================================================
# accuracy.py : integer model against float64 on the scene set
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import scenes                # noqa: E402
import sgof_float            # noqa: E402
import sgof_model as model   # noqa: E402

MEAN_TARGET = 0.03
MAX_TARGET  = 0.25

FIXED_SET  = ("acc_translate", "acc_rotate", "acc_zoom", "acc_mixed")
LISTED_SET = ("big_rotate_1deg", "big_zoom_1p02", "big_translate_8px", "perf_rotate_4deg",
              "perf_translate")

QUICK_WIDTH  = 320
QUICK_HEIGHT = 200

# Border left out of the information-only interior figure, two coarsest-level pixels
INTERIOR_MARGIN = 8


def endpoint_error(u_a, v_a, u_b, v_b, margin=0):
    error = np.hypot(u_a - u_b, v_a - v_b)
    if margin:
        error = error[margin:-margin, margin:-margin]
    return float(error.mean()), float(error.max())


def measure(scene):
    width, height, levels = scene.width, scene.height, scene.levels
    iters = [scene.iters] * levels
    first, second = scenes.frames(scene, width, height, 2)

    # Integer model
    prev_pyramid = model.build_pyramid(first, levels)
    output = model.run_job(prev_pyramid, second,
                           {"width": width, "height": height, "alpha2": scene.alpha2,
                            "iters": iters}, levels)
    int_u, int_v = model.split_flow_words(output["flow"])
    int_u = int_u / sgof_float.FLOW_SCALE
    int_v = int_v / sgof_float.FLOW_SCALE

    # Float64 model and quantization floor
    ref_u, ref_v = sgof_float.run_job(first, second, scene.alpha2, iters, levels)
    new_pyramid = [second] + output["new_pyr"]
    floor_u, floor_v = sgof_float.run_job(first, second, scene.alpha2, iters, levels, quantize=True,
                                          prev_pyramid=prev_pyramid, new_pyramid=new_pyramid)

    true_u, true_v = scenes.true_flow(scene, width, height)
    return {
        "model":       endpoint_error(int_u, int_v, ref_u, ref_v),
        "interior":    endpoint_error(int_u, int_v, ref_u, ref_v, INTERIOR_MARGIN),
        "floor":       endpoint_error(floor_u, floor_v, ref_u, ref_v),
        "model_truth": endpoint_error(int_u, int_v, true_u, true_v),
        "float_truth": endpoint_error(ref_u, ref_v, true_u, true_v),
    }


HEADER = ("accuracy: scene                 mean     max   floor   floor   inner   inner   truth   truth  verdict\n"
          "accuracy:                         px      px    mean     max    mean     max   model   float")


def report(name, figures, fixed):
    mean, peak = figures["model"]
    meets = mean <= MEAN_TARGET and peak <= MAX_TARGET
    if fixed:
        verdict = "PASS" if meets else "FAIL"
    else:
        verdict = "outside the fixed set, " + ("within targets" if meets else "outside targets")
    columns = (mean, peak) + figures["floor"] + figures["interior"] + (
        figures["model_truth"][0], figures["float_truth"][0])
    print(f"accuracy: {name:<18} " + " ".join(f"{value:7.4f}" for value in columns) + f"  {verdict}",
          flush=True)
    return meets


def main(argv=None):
    parser = argparse.ArgumentParser(description="Endpoint error of the integer model against float64.")
    parser.add_argument("--quick", action="store_true",
                        help=f"fixed set only, at {QUICK_WIDTH}x{QUICK_HEIGHT}")
    parser.add_argument("--scene", action="append", help="run only these scenes")
    args = parser.parse_args(argv)

    runs = [(name, True) for name in FIXED_SET]
    if not args.quick:
        runs += [(name, False) for name in LISTED_SET]
    if args.scene:
        runs = [(name, fixed) for name, fixed in runs if name in args.scene]
        if not runs:
            parser.error("no known scene selected")

    print(f"accuracy: targets mean <= {MEAN_TARGET} px, max <= {MAX_TARGET} px over every pixel; "
          f"inner leaves out an {INTERIOR_MARGIN} px border and is for information only")
    print(HEADER)
    failed = 0
    passed = 0
    for name, fixed in runs:
        scene = scenes.get_scene(name)
        if args.quick:
            scene = scenes.with_overrides(scene, width=QUICK_WIDTH, height=QUICK_HEIGHT)
        meets = report(name, measure(scene), fixed)
        if fixed:
            passed += meets
            failed += not meets

    size = f"{QUICK_WIDTH}x{QUICK_HEIGHT}" if args.quick else "full size"
    print(f"accuracy: {passed} passed, {failed} failed ({size})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
