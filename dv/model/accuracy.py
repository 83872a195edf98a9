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


def grey_levels(pyramid):
    # Integer pyramid (8-bit level 0, Q8.8 levels 1 and up) in grey levels
    return [np.asarray(pyramid[0], dtype=np.float64)] + [
        np.asarray(level, dtype=np.float64) / 256.0 for level in pyramid[1:]]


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

    # Float64 model and quantization floor, the floor on the stored Q8.8 levels in grey levels
    ref_u, ref_v = sgof_float.run_job(first, second, scene.alpha2, iters, levels)
    floor_u, floor_v = sgof_float.run_job(first, second, scene.alpha2, iters, levels, quantize=True,
                                          prev_pyramid=grey_levels(prev_pyramid),
                                          new_pyramid=grey_levels([second] + output["new_pyr"]))

    true_u, true_v = scenes.true_flow(scene, width, height)
    return {
        "model":       endpoint_error(int_u, int_v, ref_u, ref_v),
        "interior":    endpoint_error(int_u, int_v, ref_u, ref_v, INTERIOR_MARGIN),
        "floor":       endpoint_error(floor_u, floor_v, ref_u, ref_v),
        "model_truth": endpoint_error(int_u, int_v, true_u, true_v),
        "float_truth": endpoint_error(ref_u, ref_v, true_u, true_v),
    }


HEADER = ("accuracy: scene                 mean     max   floor   floor   inner   inner   truth   truth  "
          "verdict\n"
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


# Motion range: translations along x at the size and levels of the fixed set
RANGE_TARGET   = 0.25
RANGE_TEMPLATE = "acc_translate"
RANGE_STEP     = 0.5
RANGE_LIMIT    = 12.0


def truth_errors(scene):
    # Endpoint errors of the integer and the float64 model against the true motion of the scene
    width, height, levels = scene.width, scene.height, scene.levels
    iters = [scene.iters] * levels
    first, second = scenes.frames(scene, width, height, 2)
    output = model.run_job(model.build_pyramid(first, levels), second,
                           {"width": width, "height": height, "alpha2": scene.alpha2, "iters": iters},
                           levels)
    int_u, int_v = model.split_flow_words(output["flow"])
    ref_u, ref_v = sgof_float.run_job(first, second, scene.alpha2, iters, levels)
    true_u, true_v = scenes.true_flow(scene, width, height)
    return (endpoint_error(int_u / sgof_float.FLOW_SCALE, int_v / sgof_float.FLOW_SCALE, true_u, true_v),
            endpoint_error(ref_u, ref_v, true_u, true_v))


def motion_range(step, limit, width=None, height=None):
    base = scenes.with_overrides(scenes.get_scene(RANGE_TEMPLATE), width=width, height=height)
    print(f"motion range: {RANGE_TEMPLATE} texture at {base.width}x{base.height}, {base.levels} levels, "
          f"{base.iters} iterations, ALPHA2 {base.alpha2}, translation (t, 0) in steps of {step} px; "
          f"tracked while the mean endpoint error against the true motion is below {RANGE_TARGET} px")
    largest = None
    broken = None
    count = int(round(limit / step))
    for index in range(1, count + 1):
        shift = index * step
        scene = scenes.with_overrides(base, translate=(shift, 0.0))
        (mean, peak), (float_mean, _) = truth_errors(scene)
        tracked = mean < RANGE_TARGET
        print(f"motion range: t {shift:5.2f} px  model mean {mean:7.4f} px  max {peak:7.3f} px  "
              f"float64 mean {float_mean:7.4f} px  {'tracked' if tracked else 'not tracked'}", flush=True)
        if tracked and broken is None:
            largest = shift
        elif not tracked and broken is None:
            broken = shift
    if largest is None:
        print("motion range: no translation of the scan is tracked")
        return 1
    tail = f", first miss at {broken:.2f} px" if broken is not None else ", every step of the scan tracked"
    print(f"motion range: tracked up to {largest:.2f} px along x{tail}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Endpoint error of the integer model against float64.")
    parser.add_argument("--quick", action="store_true",
                        help=f"fixed set only, at {QUICK_WIDTH}x{QUICK_HEIGHT}")
    parser.add_argument("--scene", action="append", help="run only these scenes")
    parser.add_argument("--motion-range", action="store_true",
                        help="measure the largest tracked translation along x instead")
    parser.add_argument("--step", type=float, default=RANGE_STEP,
                        help="translation step of --motion-range in px")
    parser.add_argument("--limit", type=float, default=RANGE_LIMIT,
                        help="largest translation of --motion-range in px")
    parser.add_argument("--textures", type=int, default=0,
                        help="run the motions of the fixed set on this many other textures instead, "
                             "with texture and noise seeds texture-sN and noise-sN")
    parser.add_argument("--width", type=int, help="frame width of --motion-range")
    parser.add_argument("--height", type=int, help="frame height of --motion-range")
    args = parser.parse_args(argv)
    if args.motion_range:
        if args.step <= 0 or args.limit < args.step:
            parser.error("--step must be positive and --limit at least one step")
        return motion_range(args.step, args.limit, args.width, args.height)

    runs = [(name, name, True, {}) for name in FIXED_SET]
    if args.textures > 0:
        # Same motions and settings as the fixed set, other textures and noise
        runs = [(f"{name}/s{n}", name, True, {"texture_seed": f"texture-s{n}", "noise_seed": f"noise-s{n}"})
                for n in range(args.textures) for name in FIXED_SET]
    elif not args.quick:
        runs += [(name, name, False, {}) for name in LISTED_SET]
    if args.scene:
        runs = [run for run in runs if run[1] in args.scene]
        if not runs:
            parser.error("no known scene selected")

    print(f"accuracy: targets mean <= {MEAN_TARGET} px, max <= {MAX_TARGET} px over every pixel; "
          f"inner leaves out an {INTERIOR_MARGIN} px border and is for information only")
    print(HEADER)
    failed = 0
    passed = 0
    for label, name, fixed, seeds in runs:
        scene = scenes.with_overrides(scenes.get_scene(name), **seeds)
        if args.quick:
            scene = scenes.with_overrides(scene, width=QUICK_WIDTH, height=QUICK_HEIGHT)
        meets = report(label, measure(scene), fixed)
        if fixed:
            passed += meets
            failed += not meets

    size = f"{QUICK_WIDTH}x{QUICK_HEIGHT}" if args.quick else "full size"
    print(f"accuracy: {passed} passed, {failed} failed ({size})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
