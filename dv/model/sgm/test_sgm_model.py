#!/usr/bin/env python3
# =============================================================================
# test_sgm_model.py : self-checks of the stereo model
# =============================================================================

import argparse
import contextlib
import io
import os
import sys
import tempfile
import traceback
from dataclasses import replace
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case               # noqa: E402
import sgm_model as model     # noqa: E402
import sgm_quality as quality # noqa: E402
import sgm_scenes as scenes   # noqa: E402

TESTS = []


def test(function):
    TESTS.append(function)
    return function


# -----------------------------------------------------------------------------
# Scalar reference
# -----------------------------------------------------------------------------

def s_census(frame, x, y):
    height, width = len(frame), len(frame[0])
    centre = frame[y][x]
    value = 0
    for dy in range(-3, 4):
        for dx in range(-3, 4):
            n = 7 * (dy + 3) + (dx + 3)
            if n == 24:
                continue
            k = n if n < 24 else n - 1
            sample = frame[min(max(y + dy, 0), height - 1)][min(max(x + dx, 0), width - 1)]
            if sample < centre:
                value |= 1 << k
    return value


def s_round_offset(a, b, c):
    den = a + c - 2 * b
    num = a - c
    q = (16 * abs(num)) // den
    return (1 if num > 0 else -1 if num < 0 else 0) * ((q + 1) // 2)


def s_job(left, right, ndisp, p1, p2, lr_en, lr_max):
    height, width = len(left), len(left[0])
    lc = [[s_census(left, x, y) for x in range(width)] for y in range(height)]
    rc = [[s_census(right, x, y) for x in range(width)] for y in range(height)]
    cost = [[[bin(lc[y][x] ^ rc[y][x - d]).count("1") if x - d >= 0 else 48 for d in range(ndisp)]
             for x in range(width)] for y in range(height)]

    neighbours = {"left": (-1, 0), "top_left": (-1, -1), "top": (0, -1), "top_right": (1, -1)}
    paths = {}
    for path, (ox, oy) in neighbours.items():
        terms = [[None] * width for _ in range(height)]
        for y in range(height):
            for x in range(width):
                qx, qy = x + ox, y + oy
                if not (0 <= qx < width and 0 <= qy < height):
                    terms[y][x] = list(cost[y][x])
                    continue
                prev = terms[qy][qx]
                low = min(prev)
                row = []
                for d in range(ndisp):
                    options = [prev[d], min(low + p2, 255)]
                    if d > 0:
                        options.append(min(prev[d - 1] + p1, 255))
                    if d < ndisp - 1:
                        options.append(min(prev[d + 1] + p1, 255))
                    row.append(cost[y][x][d] + min(options) - low)
                terms[y][x] = row
        paths[path] = terms

    sums = [[[sum(paths[p][y][x][d] for p in neighbours) for d in range(ndisp)] for x in range(width)]
            for y in range(height)]
    words = [[0] * width for _ in range(height)]
    for y in range(height):
        right_disp = []
        for xr in range(width):
            best = None
            for d in range(ndisp):
                if xr + d <= width - 1 and (best is None or sums[y][xr + d][d] < sums[y][xr + best][best]):
                    best = d
            right_disp.append(best)
        for x in range(width):
            s = sums[y][x]
            d_star = s.index(min(s))
            offset = 0
            if 0 < d_star < ndisp - 1:
                offset = s_round_offset(s[d_star - 1], s[d_star], s[d_star + 1])
            invalid = d_star > x or (lr_en and abs(d_star - right_disp[x - d_star]) > lr_max)
            words[y][x] = 0xFFFF if invalid else 16 * d_star + offset
    return {"cost": cost, "paths": paths, "sums": sums, "words": words}


def compare_with_scalar(left, right, ndisp, p1, p2, lr_en, lr_max):
    fast = model.run_job(left, right, ndisp, p1, p2, lr_en, lr_max, keep_paths=True)
    slow = s_job(left.tolist(), right.tolist(), ndisp, p1, p2, lr_en, lr_max)
    assert np.array_equal(fast["cost"], np.array(slow["cost"])), "cost differs"
    for path in model.PATHS:
        assert np.array_equal(fast["paths"][path], np.array(slow["paths"][path])), f"path {path} differs"
    assert np.array_equal(fast["sums"], np.array(slow["sums"])), "sums differ"
    assert np.array_equal(fast["words"], np.array(slow["words"])), "words differ"
    return fast


# -----------------------------------------------------------------------------
# Census and cost
# -----------------------------------------------------------------------------

@test
def test_census_raster_ramp():
    # Raster-increasing 7x7 frame: at the centre exactly the 24 earlier neighbours are smaller
    ramp = np.arange(49, dtype=np.uint8).reshape(7, 7)
    assert int(model.census(ramp)[3, 3]) == (1 << 24) - 1
    assert int(model.census(255 - ramp)[3, 3]) == ((1 << 48) - 1) ^ ((1 << 24) - 1)


@test
def test_census_single_neighbour():
    frame = np.full((9, 9), 100, dtype=np.uint8)
    frame[4, 5] = 50
    # (dx, dy) = (2, 1) from (3, 3) is n = 33, bit 32
    assert int(model.census(frame)[3, 3]) == 1 << 32
    # From (6, 5) the same sample is (dx, dy) = (-1, -1), n = 16, bit 16
    assert int(model.census(frame)[5, 6]) == 1 << 16


@test
def test_census_edge_clamp():
    frame = np.full((8, 8), 100, dtype=np.uint8)
    frame[0, 1] = 50
    # At (0, 0) the rows -3..0 of column 1 all read (1, 0): n = 4, 11, 18, 25, bits 4, 11, 18, 24
    expected = (1 << 4) | (1 << 11) | (1 << 18) | (1 << 24)
    assert int(model.census(frame)[0, 0]) == expected


@test
def test_cost_outside_is_48():
    rng = scenes.rng_of("model-test:cost")
    left = rng.integers(0, 256, (8, 40)).astype(np.uint8)
    right = rng.integers(0, 256, (8, 40)).astype(np.uint8)
    cost = model.cost_volume(model.census(left), model.census(right), 32)
    for x in range(32):
        assert np.all(cost[:, x, x + 1:] == 48)
    assert cost.max() <= 48


# -----------------------------------------------------------------------------
# Path aggregation
# -----------------------------------------------------------------------------

@test
def test_left_path_saturation_case():
    # Flat frames with P1 = P2 = 127: on the left path at d = 10, L = 48, 96, 144, 175 at x = 0..3, M = 0
    frame = np.full((8, 32), 77, dtype=np.uint8)
    result = model.run_job(frame, frame, 32, 127, 127, keep_paths=True)
    terms = result["paths"]["left"][0, :, :].astype(np.int64)
    assert list(terms[0:5, 10]) == [48, 96, 144, 175, 175], list(terms[0:5, 10])
    assert list(terms[0:4].min(axis=1)) == [0, 0, 0, 0]


@test
def test_max_cost_scene_saturates():
    left, right, _, _ = scenes.make_pair(scenes.get_scene("max_cost"), 64, 8, 32)
    result = model.run_job(left, right, 32, 127, 127, keep_paths=True)
    for path, terms in result["paths"].items():
        assert terms.max() == 175, f"{path}: max L {terms.max()}"
        assert (terms > 128).mean() > 0.3, f"{path}: few operands past 255"


@test
def test_path_step_operand_saturation():
    previous = np.array([[175, 175, 0, 175]], dtype=np.int16)
    cost = np.array([[48, 48, 48, 48]], dtype=np.int16)
    out = model.path_step(previous, cost, 127, 127)
    # t3 = 127 wins for d = 0, 1, 3; d = 2 keeps t0 = 0
    assert out.tolist() == [[175, 175, 48, 175]]


# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------

def offset_of(a, b, c, ndisp=32, at=5):
    sums = np.full((1, 1, ndisp), 600, dtype=np.uint16)
    sums[0, 0, at - 1:at + 2] = (a, b, c)
    best, offset = model.left_disparity(sums)
    assert best[0, 0] == at
    return int(offset[0, 0])


@test
def test_subpixel_hand_values():
    assert offset_of(11, 10, 10) == 8       # den = 1, num = 1
    assert offset_of(15, 10, 10) == 8       # |num| = den
    assert offset_of(13, 10, 11) == 4       # 0.25 px exactly
    assert offset_of(11, 10, 12) == -3      # -2.67 sixteenths
    assert offset_of(11, 10, 41) == -8      # q = 15
    assert offset_of(20, 10, 20) == 0


@test
def test_subpixel_half_away_from_zero():
    for left in range(1, 40):
        for right in range(0, 40):
            a, b, c = 100 + left, 100, 100 + right
            exact = Fraction(16 * (a - c), 2 * (a + c - 2 * b))
            magnitude = abs(exact)
            rounded = int(magnitude + Fraction(1, 2))
            expected = rounded if exact >= 0 else -rounded
            assert offset_of(a, b, c) == expected, (a, b, c)


@test
def test_subpixel_zero_at_range_ends():
    sums = np.full((1, 2, 32), 300, dtype=np.uint16)
    sums[0, 0, 0] = 10
    sums[0, 0, 1] = 11
    sums[0, 1, 31] = 10
    sums[0, 1, 30] = 11
    best, offset = model.left_disparity(sums)
    assert best.tolist() == [[0, 31]] and offset.tolist() == [[0, 0]]


@test
def test_ties_take_smallest_d():
    sums = np.full((1, 40, 32), 500, dtype=np.uint16)
    sums[0, 39, 5] = 100
    sums[0, 39, 9] = 100
    best, _ = model.left_disparity(sums)
    assert best[0, 39] == 5
    # Right pixel 30: S(30 + 5, 5) and S(30 + 9, 9) tie
    sums[0, 35, 5] = 100
    right = model.right_disparity(sums)
    assert right[0, 30] == 5


@test
def test_right_disparity_at_right_edge():
    width, ndisp = 40, 32
    sums = np.full((1, width, ndisp), 400, dtype=np.uint16)
    # Right pixel 36 may use d 0 to 3 only. A lower sum at d = 4 lies at x = 40, off the row.
    sums[0, 39, 3] = 200
    sums[0, 38, 2] = 100
    right = model.right_disparity(sums)
    assert right[0, 36] == 2
    assert right[0, 39] == 0
    sums[0, 39, 0] = 50
    assert model.right_disparity(sums)[0, 39] == 0


@test
def test_lr_max_zero_and_three():
    best = np.array([[0, 1, 2, 3, 4, 5, 6, 7]], dtype=np.int32)
    offset = np.zeros_like(best)
    # Every pixel x has d* = x, so the check reads dR at column 0
    for partner, lr_max, valid in ((0, 0, [0]), (3, 3, [0, 1, 2, 3, 4, 5, 6]), (3, 0, [3])):
        right = np.full((1, 8), partner, dtype=np.int32)
        words, invalid = model.output_words(best, offset, right, True, lr_max)
        assert [x for x in range(8) if not invalid[0, x]] == valid, (partner, lr_max)
    words, invalid = model.output_words(best, offset, np.full((1, 8), 7, dtype=np.int32), False, 0)
    assert not invalid.any() and words.tolist() == [[16 * x for x in range(8)]]


@test
def test_invalid_when_disparity_exceeds_x():
    best = np.array([[1, 1, 3, 2]], dtype=np.int32)
    words, _ = model.output_words(best, np.zeros_like(best), np.zeros_like(best), False, 0)
    assert words.tolist() == [[0xFFFF, 16, 0xFFFF, 32]]


# -----------------------------------------------------------------------------
# Whole job against the scalar reference
# -----------------------------------------------------------------------------

@test
def test_scalar_noise():
    left, right, _, _ = scenes.make_pair(scenes.get_scene("noise"), 40, 9, 32)
    compare_with_scalar(left, right, 32, 10, 120, 1, 1)


@test
def test_scalar_max_cost():
    left, right, _, _ = scenes.make_pair(scenes.get_scene("max_cost"), 48, 8, 48)
    compare_with_scalar(left, right, 48, 127, 127, 1, 3)


@test
def test_scalar_box_lr_zero_odd_size():
    left, right, _, _ = scenes.make_pair(scenes.get_scene("box"), 37, 11, 32)
    compare_with_scalar(left, right, 32, 7, 90, 1, 0)


@test
def test_scalar_width_equals_ndisp():
    left, right, _, _ = scenes.make_pair(scenes.get_scene("slant"), 32, 9, 32)
    compare_with_scalar(left, right, 32, 1, 1, 0, 0)


@test
def test_scalar_flat_and_low_texture():
    left, right, _, _ = scenes.make_pair(scenes.get_scene("flat"), 33, 8, 32)
    compare_with_scalar(left, right, 32, 10, 120, 1, 1)
    left, right, _, _ = scenes.make_pair(scenes.get_scene("low_texture"), 35, 13, 32)
    compare_with_scalar(left, right, 32, 20, 40, 1, 2)


@test
def test_textured_plane_is_found():
    left, right, truth, occluded = scenes.make_pair(scenes.get_scene("plane"), 96, 24, 32)
    words = model.run_job(left, right, 32, 10, 120)["words"].astype(np.int64)
    used = (~occluded) & (words != model.INVALID_WORD)
    error = np.abs(words[used] - scenes.truth_words(truth)[used])
    assert used.sum() > 0.9 * (~occluded).sum()
    assert np.mean(error > 16) < 0.01 and np.median(error) <= 4


# -----------------------------------------------------------------------------
# Scenes
# -----------------------------------------------------------------------------

def integer_scene(planes):
    # Noise-free copy with integer disparities, so that right[x - d] equals left[x]
    return replace(scenes.SCENES["box"], planes=planes, noise=0.0, gain=1.0, offset=0.0)


@test
def test_scene_right_view_by_construction():
    width, height, ndisp = 64, 16, 32
    scene = integer_scene((scenes.Plane(0.25, 0.0),
                           scenes.Plane(0.5, 0.0, box=(0.5, 0.75, 0.25, 0.75))))
    left, right, truth, occluded = scenes.make_pair(scene, width, height, ndisp)
    assert set(np.unique(truth)) == {8.0, 16.0}
    for y in range(height):
        for x in range(width):
            d = int(truth[y, x])
            if not occluded[y, x]:
                assert right[y, x - d] == left[y, x], (x, y)
    # The box spans x 32..47, y 4..11: the background from x = 32 - 8 to 31 is hidden in the right view
    hidden = [x for x in range(width) if occluded[8, x]]
    assert hidden == list(range(0, 8)) + list(range(24, 32)), hidden
    assert not occluded[2, 8:].any()


@test
def test_scenes_deterministic_and_named():
    for name in scenes.SCENES:
        first = scenes.make_pair(scenes.get_scene(name), 40, 10, 32)
        second = scenes.make_pair(scenes.get_scene(name), 40, 10, 32)
        for a, b in zip(first, second):
            assert (a is None and b is None) or np.array_equal(a, b), name
    plain = scenes.make_pair(scenes.get_scene("plane"), 40, 10, 32)[0]
    other = scenes.make_pair(scenes.get_scene("plane", "texture-z"), 40, 10, 32)[0]
    assert not np.array_equal(plain, other)


@test
def test_scene_truth_in_range():
    for ndisp in (32, 64, 128):
        for name in scenes.QUALITY_SCENES:
            _, _, truth, occluded = scenes.make_pair(scenes.get_scene(name), max(ndisp, 160), 20, ndisp)
            assert truth.min() >= 0 and truth.max() <= ndisp - 1, (name, ndisp)
            assert (~occluded).mean() > 0.5


# -----------------------------------------------------------------------------
# Case folder and quality measure
# -----------------------------------------------------------------------------

@test
def test_case_folder():
    with tempfile.TemporaryDirectory() as folder:
        out = os.path.join(folder, "case")
        with contextlib.redirect_stdout(io.StringIO()):
            code = gen_case.main(["--scene", "box", "--width", "40", "--height", "9", "--ndisp", "32",
                                  "--dumps", "--stride-pad", "32",
                                  "--next", "--scene", "max_cost", "--width", "48", "--height", "8",
                                  "--ndisp", "48", "--p1", "127", "--p2", "127", "--lr-max", "3",
                                  "--next", "--scene", "noise", "--width", "32", "--height", "8",
                                  "--no-lr", "--out", out])
        assert code == 0
        with open(os.path.join(out, "jobs.txt")) as handle:
            names = handle.read().split()
        assert names == ["job0", "job1", "job2"]

        spans = []
        for name in names:
            job = os.path.join(out, name)
            desc = gen_case.read_desc(os.path.join(job, "desc.txt"))
            width, height, ndisp = desc["width"], desc["height"], desc["ndisp"]
            for key in ("left_base", "left_stride", "right_base", "right_stride", "out_base", "out_stride"):
                assert desc[key] % 16 == 0, key
            assert desc["left_stride"] >= width and desc["right_stride"] >= width
            assert desc["out_stride"] >= 2 * width
            for key, stride in (("left_base", "left_stride"), ("right_base", "right_stride"),
                                ("out_base", "out_stride")):
                spans.append((desc[key], desc[key] + desc[stride] * height))

            left = gen_case.read_hex(os.path.join(job, "left.hex"), 2).reshape(height, width)
            right = gen_case.read_hex(os.path.join(job, "right.hex"), 2).reshape(height, width)
            expected = gen_case.read_hex(os.path.join(job, "expected.hex"), 4).reshape(height, width)
            result = model.run_job(left, right, ndisp, desc["p1"], desc["p2"], desc["lr_en"], desc["lr_max"])
            assert np.array_equal(result["words"], expected), name
            has_dumps = os.path.exists(os.path.join(job, "costs.hex"))
            assert has_dumps == (name == "job0")
            if has_dumps:
                costs = gen_case.read_hex(os.path.join(job, "costs.hex"), 2)
                sums = gen_case.read_hex(os.path.join(job, "sums.hex"), 3)
                assert np.array_equal(costs.reshape(height, width, ndisp), result["cost"])
                assert np.array_equal(sums.reshape(height, width, ndisp), result["sums"])
            assert os.path.exists(os.path.join(job, "truth.hex")) == (name == "job0")

        assert gen_case.read_desc(os.path.join(out, "job1", "desc.txt"))["lr_max"] == 3
        assert gen_case.read_desc(os.path.join(out, "job2", "desc.txt"))["lr_en"] == 0
        spans.sort()
        for (_, end), (start, _) in zip(spans, spans[1:]):
            assert start >= end, "buffers overlap"


@test
def test_case_refuses_invalid_job():
    for argv in (["--width", "31", "--ndisp", "32"], ["--ndisp", "40"], ["--height", "7"],
                 ["--p1", "20", "--p2", "10"], ["--stride-pad", "8"]):
        with tempfile.TemporaryDirectory() as folder:
            try:
                gen_case.main(argv + ["--out", folder])
            except SystemExit as stop:
                assert stop.code not in (0, None), argv
            else:
                raise AssertionError(f"accepted {argv}")


@test
def test_quality_figures():
    truth = np.array([[160, 160, 160, 160, 160]])
    occluded = np.array([[0, 0, 0, 0, 1]])
    words = np.array([[160, 168, 200, 0xFFFF, 0]])
    figures = quality.measure(words, truth, occluded)
    assert figures["counted"] == 4 and figures["valid"] == 3
    assert abs(figures["valid_share"] - 0.75) < 1e-12
    assert abs(figures["bad_share"] - 1 / 3) < 1e-12
    assert abs(figures["mae"] - (0 + 0.5 + 2.5) / 3) < 1e-12
    assert figures["misses"] == ["valid", "bad", "mae"]
    assert quality.measure(truth, truth, occluded)["misses"] == []
    none_valid = quality.measure(np.full((1, 5), 0xFFFF), truth, occluded)
    assert none_valid["misses"] == ["valid", "bad", "mae"]


@test
def test_quality_from_words_file():
    with tempfile.TemporaryDirectory() as folder:
        out = os.path.join(folder, "case")
        gen_case.main(["--scene", "plane", "--width", "96", "--height", "24", "--ndisp", "32", "--out", out])
        expected = os.path.join(out, "job0", "expected.hex")
        text = io.StringIO()
        with contextlib.redirect_stdout(text):
            code = quality.main(["--words", expected, "--case", out])
        assert code == 0, text.getvalue()

        # Every word invalid misses the valid share
        broken = os.path.join(folder, "broken.hex")
        with open(broken, "w") as handle:
            handle.write("ffff\n" * (96 * 24))
        with contextlib.redirect_stdout(io.StringIO()):
            assert quality.main(["--words", broken, "--case", out]) == 1

        # A short or unparsable file stops the measure
        with open(broken, "w") as handle:
            handle.write("0180\n" * 10)
        try:
            with contextlib.redirect_stdout(io.StringIO()):
                quality.main(["--words", broken, "--case", out])
        except SystemExit as stop:
            assert stop.code not in (0, None)
        else:
            raise AssertionError("short words file accepted")
        with open(broken, "w") as handle:
            handle.write("01x0\n")
        try:
            with contextlib.redirect_stdout(io.StringIO()):
                quality.main(["--words", broken, "--case", out])
        except SystemExit as stop:
            assert stop.code not in (0, None)
        else:
            raise AssertionError("unparsable words file accepted")


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(description="Self-checks of the stereo model.")
    parser.add_argument("-k", dest="pattern", help="run only tests whose name contains this")
    args = parser.parse_args(argv)
    passed = failed = 0
    for function in TESTS:
        name = function.__name__
        if args.pattern and args.pattern not in name:
            continue
        try:
            function()
        except Exception as error:
            failed += 1
            print(f"sgm model: FAIL {name}: {error!r}")
            if not isinstance(error, AssertionError):
                print(traceback.format_exc(limit=3))
        else:
            passed += 1
    if passed + failed == 0:
        print("sgm model: no test ran")
        return 1
    print(f"sgm model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
