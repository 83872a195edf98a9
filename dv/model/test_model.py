#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-checks of the integer and float models
# =============================================================================

import os
import sys
import tempfile
import traceback
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case              # noqa: E402
import scenes                # noqa: E402
import sgof_float            # noqa: E402
import sgof_model as model   # noqa: E402

TESTS = []
KNOWN_ISSUES = {}


def test(function):
    TESTS.append(function)
    return function


def known_issue(reason):
    def mark(function):
        KNOWN_ISSUES[function.__name__] = reason
        return function
    return mark


def rng_for(name):
    return scenes.rng_of(f"model-test:{name}")


# -----------------------------------------------------------------------------
# Scalar reference helpers
# -----------------------------------------------------------------------------

def s_rnd(a, k):
    return (a + (1 << (k - 1))) >> k


def s_sat(a, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, a))


def s_clamp(a, low, high):
    return max(low, min(high, a))


def relative_error(d, e, m):
    return np.abs((1024 + m) * np.exp2(-(e + 11).astype(np.float64)) * d - 1.0)


# -----------------------------------------------------------------------------
# Reciprocal
# -----------------------------------------------------------------------------

@test
def test_recip_table():
    table = model.recip_table()
    assert len(table) == 64
    for i, value in enumerate(table):
        exact = Fraction(1 << 19, 129 + 2 * i) + Fraction(1, 2)
        assert value == exact.numerator // exact.denominator, f"T[{i}] = {value}"
    assert table[0] == 4064 and table[63] == 2056


@test
def test_recip_every_d_to_2_20():
    d = np.arange(1, (1 << 20) + 1, dtype=np.int64)
    e, m = model.recip(d)
    assert np.all((d >> e) == 1), "exponent is not the leading one"
    assert np.all((m >= 0) & (m <= 1023))
    worst = relative_error(d, e, m).max()
    assert worst < 2.0 ** -10, f"worst relative error {worst:.3e}"


@test
def test_recip_large_d():
    rng = rng_for("recip")
    powers = np.array([1 << bit for bit in range(26)], dtype=np.int64)
    edges = np.concatenate([powers, powers + 1, powers[1:] - 1, [(1 << 26) - 1]])
    d = np.concatenate([edges, rng.integers(1 << 20, 1 << 26, 1_000_000)])
    e, m = model.recip(d)
    assert np.all((d >> e) == 1)
    worst = relative_error(d, e, m).max()
    assert worst < 2.0 ** -10, f"worst relative error {worst:.3e}"


@test
def test_recip_documented_bound():
    d = np.arange(1, (1 << 20) + 1, dtype=np.int64)
    e, m = model.recip(d)
    worst = relative_error(d, e, m).max()
    assert worst < 2.0 ** -10, f"worst relative error {worst:.3e} = 2^{np.log2(worst):.2f}"


@test
def test_recip_scalar_steps():
    rng = rng_for("recip-scalar")
    table = model.recip_table()
    for d in list(rng.integers(1, 1 << 26, 2000)) + [1, 2, 3, (1 << 26) - 1, 1 << 25]:
        d = int(d)
        e = d.bit_length() - 1
        n = d << (25 - e)
        i = (n >> 19) & 63
        q = (n >> 10) & 0xFFFF
        y0 = table[i]
        y1 = y0 * (((1 << 28) - q * y0) >> 11)
        s = s_clamp((y1 + (1 << 16)) >> 17, 1024, 2047)
        got_e, got_m = model.recip(np.array([d]))
        assert (int(got_e[0]), int(got_m[0])) == (e, s - 1024), f"D = {d}"


# -----------------------------------------------------------------------------
# Pyramid, upsample, warp, gradients
# -----------------------------------------------------------------------------

@test
def test_pyramid_against_scipy():
    from scipy import ndimage
    rng = rng_for("pyramid")
    kernel = np.outer([1, 4, 6, 4, 1], [1, 4, 6, 4, 1]).astype(np.int64)
    for height, width in [(64, 64), (17, 9), (33, 50), (1, 1), (2, 7), (800, 1280)]:
        image = rng.integers(0, 256, (height, width)).astype(np.uint8)
        full = ndimage.convolve(image.astype(np.int64), kernel, mode="nearest")
        expected = (full[::2, ::2] + 128) >> 8
        got = model.pyr_down(image)
        assert got.shape == ((height + 1) // 2, (width + 1) // 2)
        assert np.array_equal(got, expected), f"{width}x{height}"


@test
def test_pyramid_extremes():
    for value in (0, 255):
        image = np.full((31, 45), value, dtype=np.uint8)
        assert np.all(model.pyr_down(image) == value)


@test
def test_upsample_scalar():
    rng = rng_for("upsample")
    for coarse_h, coarse_w, height, width in [(8, 9, 16, 17), (8, 8, 16, 16), (5, 3, 9, 5)]:
        cu = rng.integers(-32768, 32768, (coarse_h, coarse_w))
        cv = rng.choice([-32768, 32767, 0, 1, -1], (coarse_h, coarse_w))
        wu, wv = model.upsample(cu, cv, width, height)
        for y in range(height):
            for x in range(width):
                x0, y0 = x >> 1, y >> 1
                x1 = min(x0 + (x & 1), coarse_w - 1)
                y1 = min(y0 + (y & 1), coarse_h - 1)
                for coarse, fine in ((cu, wu), (cv, wv)):
                    s = int(coarse[y0, x0] + coarse[y0, x1] + coarse[y1, x0] + coarse[y1, x1])
                    assert fine[y, x] == s_sat(s_rnd(s, 1), 16), f"({x}, {y})"


@test
def test_warp_against_bilinear():
    from scipy import ndimage
    rng = rng_for("warp")
    height, width = 37, 53
    i2 = rng.integers(0, 256, (height, width)).astype(np.uint8)
    for spread in (64, 700, 32768):
        wu = rng.integers(-spread, spread, (height, width))
        wv = rng.integers(-spread, spread, (height, width))
        wu = np.clip(wu, -32768, 32767)
        wv = np.clip(wv, -32768, 32767)
        j = model.warp(i2, wu, wv)
        ys, xs = np.mgrid[0:height, 0:width]
        sample = ndimage.map_coordinates(i2.astype(np.float64), [ys + wv / 128.0, xs + wu / 128.0],
                                         order=1, mode="nearest")
        assert j.min() >= 0 and j.max() <= 1020
        error = np.abs(j - 4.0 * sample).max()
        assert error <= 0.5 + 1e-9, f"spread {spread}: error {error}"


@test
def test_gradients_scalar():
    rng = rng_for("gradients")
    height, width = 6, 9
    i1 = rng.choice([0, 255, 17, 200], (height, width)).astype(np.uint8)
    j = rng.choice([0, 1020, 3, 511], (height, width))
    ex, ey, et = model.gradients(i1, j)
    for y in range(height):
        for x in range(width):
            xp, yp = min(x + 1, width - 1), min(y + 1, height - 1)

            def a(px, py):
                return 4 * int(i1[py, px])

            def b(px, py):
                return int(j[py, px])

            gx = a(xp, y) - a(x, y) + a(xp, yp) - a(x, yp) + b(xp, y) - b(x, y) + b(xp, yp) - b(x, yp)
            gy = a(x, yp) - a(x, y) + a(xp, yp) - a(xp, y) + b(x, yp) - b(x, y) + b(xp, yp) - b(xp, y)
            gt = b(x, y) - a(x, y) + b(xp, y) - a(xp, y) + b(x, yp) - a(x, yp) + b(xp, yp) - a(xp, yp)
            assert (ex[y, x], ey[y, x], et[y, x]) == (gx, gy, gt), f"({x}, {y})"
    assert max(np.abs(ex).max(), np.abs(ey).max(), np.abs(et).max()) <= 4080


@test
def test_gradient_range_reached():
    i1 = np.array([[0, 255], [0, 255]], dtype=np.uint8)
    j = np.array([[0, 1020], [0, 1020]])
    ex, _, _ = model.gradients(i1, j)
    assert ex[0, 0] == 4080


# -----------------------------------------------------------------------------
# Invariant record
# -----------------------------------------------------------------------------

@test
def test_record_round_trip():
    rng = rng_for("record")
    ex = rng.integers(-4096, 4096, 1000)
    ey = rng.integers(-4096, 4096, 1000)
    c = np.concatenate([rng.integers(-(1 << 22), 1 << 22, 998), [-(1 << 22), (1 << 22) - 1]])
    e = rng.integers(0, 26, 1000)
    m = rng.integers(0, 1024, 1000)
    rec = model.pack_record(ex, ey, c, e, m)
    for got, want in zip(model.unpack_record(rec), (ex, ey, c, e, m)):
        assert np.array_equal(got, want)
    one = int(model.pack_record(np.array([-1]), np.array([0]), np.array([0]), np.array([0]),
                                np.array([0]))[0])
    assert one == 0x1FFF
    top = int(model.pack_record(np.array([0]), np.array([0]), np.array([0]), np.array([31]),
                                np.array([0]))[0])
    assert top == 31 << 59


@test
def test_invariants_c_range():
    ex = np.array([4080, -4080, 0])
    ey = np.array([4080, 4080, 0])
    et = np.array([-4080, 4080, 0])
    wu = np.array([32767, 32767, 0])
    wv = np.array([32767, -32768, 0])
    c, e, m = model.invariants(ex, ey, et, wu, wv, 0)
    for index in range(3):
        raw = 128 * int(et[index]) - int(ex[index]) * int(wu[index]) - int(ey[index]) * int(wv[index])
        assert c[index] == s_rnd(raw, 6), "C must not saturate inside the gradient range"
    assert abs(int(c[0])) < 1 << 22 and abs(int(c[1])) < 1 << 22
    assert e[2] == 0 and m[2] == 1023, "ALPHA2 zero is stored as one"
    c, _, _ = model.invariants(np.array([4095]), np.array([4095]), np.array([-4096]),
                               np.array([32767]), np.array([32767]), 1)
    assert c[0] == -(1 << 22)


# -----------------------------------------------------------------------------
# Jacobi iteration
# -----------------------------------------------------------------------------

def scalar_average(u, x, y):
    height, width = len(u), len(u[0])

    def at(px, py):
        return int(u[s_clamp(py, 0, height - 1)][s_clamp(px, 0, width - 1)])

    side = at(x, y - 1) + at(x, y + 1) + at(x - 1, y) + at(x + 1, y)
    corner = at(x - 1, y - 1) + at(x + 1, y - 1) + at(x - 1, y + 1) + at(x + 1, y + 1)
    return 2 * side + corner


def scalar_jacobi(u, v, ex, ey, c, e, m, k):
    height, width = u.shape
    bayer = model.BAYER
    out_u = np.zeros_like(u)
    out_v = np.zeros_like(v)
    for y in range(height):
        for x in range(width):
            ug = s_rnd(scalar_average(u, x, y) * 87381, 16)
            vg = s_rnd(scalar_average(v, x, y) * 87381, 16)
            ub = s_sat(s_rnd(ug, 4), 16)
            vb = s_sat(s_rnd(vg, 4), 16)
            gx, gy, ee, mm = int(ex[y, x]), int(ey[y, x]), int(e[y, x]), int(m[y, x])
            nr = gx * ub + gy * vb + 64 * int(c[y, x])
            if ee <= 4:
                t = nr * (1024 + mm) * (1 << (4 - ee))
            else:
                t = s_rnd(nr * (1024 + mm), ee - 4)
            t = s_sat(t, 32)
            cu = s_sat(s_rnd(gx * t, 11), 20)
            cv = s_sat(s_rnd(gy * t, 11), 20)
            d = int(bayer[(y + k) & 3][(x + (k >> 2)) & 3])
            out_u[y, x] = s_sat((ug - cu + d) >> 4, 16)
            out_v[y, x] = s_sat((vg - cv + d) >> 4, 16)
    return out_u, out_v


@test
def test_jacobi_scalar():
    rng = rng_for("jacobi")
    height, width = 7, 11
    for trial in range(6):
        spread = (64, 4096, 32768)[trial % 3]
        u = np.clip(rng.integers(-spread, spread, (height, width)), -32768, 32767)
        v = np.clip(rng.integers(-spread, spread, (height, width)), -32768, 32767)
        ex = rng.integers(-4080, 4081, (height, width))
        ey = rng.integers(-4080, 4081, (height, width))
        c = rng.integers(-(1 << 22), 1 << 22, (height, width))
        alpha2 = int(rng.choice([1, 256, 25600, (1 << 24) - 1]))
        _, e, m = model.invariants(ex, ey, np.zeros_like(ex), np.zeros_like(ex), np.zeros_like(ex),
                                   alpha2)
        for k in (1, 4, 5, 16, 63, 64):
            got = model.jacobi(u, v, ex, ey, c, e, m, k)
            want = scalar_jacobi(u, v, ex, ey, c, e, m, k)
            assert np.array_equal(got[0], want[0]) and np.array_equal(got[1], want[1]), \
                f"trial {trial}, k {k}"


@test
def test_neighbour_average_rational():
    rng = rng_for("average")
    height, width = 9, 10
    for spread in (16, 2000, 32768):
        u = np.clip(rng.integers(-spread, spread, (height, width)), -32768, 32767)
        got = model.neighbour_average(u)
        for y in range(height):
            for x in range(width):
                total = scalar_average(u, x, y)
                exact = Fraction(total, 12) * 16
                assert got[y, x] == s_rnd(total * 87381, 16)
                bound = Fraction(1, 2) + Fraction(abs(total), 3 * 65536)
                assert abs(got[y, x] - exact) <= bound, f"({x}, {y})"
    flat = np.full((5, 5), -1234)
    assert np.all(model.neighbour_average(flat) == -1234 * 16)


@test
def test_dither_balance():
    for k0 in range(1, 65):
        values = np.stack([model.dither(4, 4, k) for k in range(k0, k0 + 16)])
        for y in range(4):
            for x in range(4):
                assert sorted(values[:, y, x]) == list(range(16)), f"k0 {k0} ({x}, {y})"
    rng = rng_for("dither")
    for g in rng.integers(-(1 << 20), 1 << 20, 200):
        g = int(g)
        for k0 in (1, 5, 13):
            total = sum((g + int(model.dither(1, 1, k)[0, 0])) >> 4 for k in range(k0, k0 + 16))
            assert total == g, f"g {g}, k0 {k0}"


@test
def test_smooth_flow_moves():
    height, width = 16, 192
    x = np.arange(width, dtype=np.int64)
    u = np.tile(x * (x + 1) // 2, (height, 1))
    start = u.copy()
    v = np.zeros_like(u)
    zeros = np.zeros_like(u)
    _, e, m = model.invariants(zeros, zeros, zeros, zeros, zeros, 25600)
    for k in range(1, 65):
        u, v = model.jacobi(u, v, zeros, zeros, zeros, e, m, k)
    # A fixed half would leave u unchanged. The ordered dither is correlated with the field
    # it has already rounded, so the centre drifts a few LSB from 64/3.
    centre = slice(width // 2 - 8, width // 2 + 8)
    moved = (u - start)[:, centre].astype(np.float64)
    ideal = 64.0 / 3.0
    assert 0.75 * ideal <= moved.mean() <= 1.25 * ideal, f"centre moved {moved.mean():.2f} LSB"
    assert moved.min() >= 0.5 * ideal, f"a centre pixel moved only {moved.min():.0f} LSB"
    assert np.all(v == 0)


# -----------------------------------------------------------------------------
# Whole job and float model
# -----------------------------------------------------------------------------

@test
def test_job_levels_chain():
    scene = scenes.get_scene("translate")
    first, second = scenes.frames(scene, 64, 48, 2)
    desc = {"width": 64, "height": 48, "alpha2": 25600, "iters": [5, 3, 2]}
    output = model.run_job(model.build_pyramid(first, 3), second, desc, 3)
    u, v = model.split_flow_words(output["flow"])
    assert np.array_equal(u, output["levels"][0][0]) and np.array_equal(v, output["levels"][0][1])
    i1 = model.build_pyramid(first, 3)
    i2 = model.build_pyramid(second, 3)
    cu, cv, _ = model.run_level(i1[2], i2[2], np.zeros((12, 16), dtype=np.int64),
                                np.zeros((12, 16), dtype=np.int64), 25600, 2)
    assert np.array_equal(cu, output["levels"][2][0])
    wu, wv = model.upsample(output["levels"][1][0], output["levels"][1][1], 64, 48)
    fu, fv, records = model.run_level(i1[0], i2[0], wu, wv, 25600, 5)
    assert np.array_equal(fu, u) and np.array_equal(fv, v)
    assert np.array_equal(records, output["records"][0])
    assert [level.shape for level in output["new_pyr"]] == [(24, 32), (12, 16)]


@test
def test_job_register_descriptor():
    scene = scenes.get_scene("rotate")
    first, second = scenes.frames(scene, 40, 36, 2)
    regs = {offset: 0 for offset in model.STAGING_OFFSETS}
    regs[model.REG_SIZE] = (36 << 16) | 40
    regs[model.REG_ALPHA2] = 0xFF000000 | 3000
    regs[model.REG_ITERS] = 0x7F000000 | (7 << 8) | 9
    by_regs = model.run_job(model.build_pyramid(first, 2), second, regs, 2)
    by_fields = model.run_job(model.build_pyramid(first, 2), second,
                              {"width": 40, "height": 36, "alpha2": 3000, "iters": [9, 7]}, 2)
    assert np.array_equal(by_regs["flow"], by_fields["flow"])


@test
def test_pyramid_only_job():
    frame = scenes.frames(scenes.get_scene("still"), 48, 40, 1)[0]
    regs = {offset: 0 for offset in model.STAGING_OFFSETS}
    regs[model.REG_SIZE] = (40 << 16) | 48
    regs[model.REG_TAG] = 1 << 16
    output = model.run_job([], frame, regs, 3)
    assert output["flow"] is None
    assert np.array_equal(output["new_pyr"][1], model.pyr_down(model.pyr_down(frame)))


@test
def test_model_follows_truth():
    for name in ("acc_translate", "acc_rotate"):
        scene = scenes.with_overrides(scenes.get_scene(name), width=320, height=200)
        first, second = scenes.frames(scene, 320, 200, 2)
        output = model.run_job(model.build_pyramid(first, 3), second,
                               {"width": 320, "height": 200, "alpha2": 25600, "iters": [16] * 3}, 3)
        u, v = model.split_flow_words(output["flow"])
        true_u, true_v = scenes.true_flow(scene, 320, 200)
        error = np.hypot(u / 128.0 - true_u, v / 128.0 - true_v)
        assert error.mean() < 0.5, f"{name}: mean error against the true motion {error.mean():.3f}"


@test
def test_float_model_basics():
    rng = rng_for("float")
    image = rng.integers(0, 256, (30, 41)).astype(np.float64)
    zero = np.zeros_like(image)
    assert np.array_equal(sgof_float.warp(image, zero, zero), image)
    assert np.allclose(sgof_float.pyr_down(np.full((9, 8), 77.0)), 77.0)
    assert np.allclose(sgof_float.neighbour_average(np.full((6, 6), 3.5)), 3.5)
    ex, ey, et = sgof_float.gradients(image, image)
    int_ex, int_ey, int_et = model.gradients(image.astype(np.uint8), 4 * image.astype(np.int64))
    assert np.allclose(ex * 16, int_ex) and np.allclose(ey * 16, int_ey) and np.allclose(et * 16, int_et)
    u, v = sgof_float.run_job(image, image, 25600, [4, 4], 2)
    assert np.abs(u).max() < 1e-12 and np.abs(v).max() < 1e-12


COVER_SCENES = {
    "warp_outside": "edge_out",
    "grad_extreme": "binary",
    "alpha2_only":  "flat",
    "upsample_sat": "ramp_offset",
    "t_shift_up":   "ramp_offset",
    "t_sat":        "ramp_offset",
    "corr_sat":     "faint_offset",
    "flow_sat":     "ramp_offset",
}


@test
def test_cover_points_reached():
    assert set(COVER_SCENES) == set(gen_case.COVER_KEYS)
    counts = {}
    for name in sorted(set(COVER_SCENES.values())):
        scene = scenes.get_scene(name)
        first, second = scenes.frames(scene, scene.width, scene.height, 2)
        stats = {}
        model.run_job(model.build_pyramid(first, scene.levels), second,
                      {"width": scene.width, "height": scene.height, "alpha2": scene.alpha2,
                       "iters": [scene.iters] * scene.levels}, scene.levels, stats)
        counts[name] = stats
    for key, name in COVER_SCENES.items():
        assert counts[name].get(key, 0) > 0, f"scene {name} does not reach {key}"


# -----------------------------------------------------------------------------
# Descriptor checks and case files
# -----------------------------------------------------------------------------

def base_regs(width=64, height=64):
    regs = {offset: 0 for offset in model.STAGING_OFFSETS}
    bases = [model.REG_PREV_BASE, model.REG_NEW_BASE, model.REG_PREV_PYR_BASE,
             model.REG_NEW_PYR_BASE, model.REG_FLOW_BASE, model.REG_WORK_BASE]
    for index, offset in enumerate(bases):
        regs[offset] = 0x1000_0000 * (index + 1)
    regs[model.REG_PREV_STRIDE] = model.r16(width)
    regs[model.REG_NEW_STRIDE] = model.r16(width)
    regs[model.REG_FLOW_STRIDE] = model.r16(4 * width)
    regs[model.REG_SIZE] = (height << 16) | width
    regs[model.REG_ALPHA2] = 25600
    regs[model.REG_ITERS] = 0x10101010
    return regs


@test
def test_validate_rules():
    assert model.validate(base_regs(), 3, 1280)[0] == model.RESULT_DONE
    cases = {
        "iters": (model.REG_ITERS, 0x10100010),
        "iters_65": (model.REG_ITERS, 0x10101041),
        "stride": (model.REG_PREV_STRIDE, 48),
        "align": (model.REG_WORK_BASE, 0x5000_0008),
        "height": (model.REG_SIZE, (4096 << 16) | 64),
        "coarse": (model.REG_SIZE, (60 << 16) | 64),
        "top": (model.REG_FLOW_BASE, (1 << 32) - 64 * 256 + 16),
    }
    for name, (offset, value) in cases.items():
        regs = base_regs()
        regs[offset] = value
        assert model.validate(regs, 3, 1280)[0] == model.RESULT_INVALID, name
    regs = base_regs()
    regs[model.REG_ITERS] = 0x00001010
    assert model.validate(regs, 2, 1280)[0] == model.RESULT_DONE, "unused level counts are ignored"
    regs[model.REG_FLOW_BASE] = (1 << 32) - 64 * 256
    assert model.validate(regs, 2, 1280)[0] == model.RESULT_DONE, "a buffer may end at 2^32"
    assert model.validate(base_regs(1281, 64), 3, 1280)[0] == model.RESULT_INVALID
    pyramid_only = {offset: 0 for offset in model.STAGING_OFFSETS}
    pyramid_only.update({model.REG_NEW_BASE: 0x100, model.REG_NEW_STRIDE: 64,
                         model.REG_NEW_PYR_BASE: 0x2000, model.REG_SIZE: (64 << 16) | 64,
                         model.REG_TAG: 1 << 16})
    assert model.validate(pyramid_only, 3, 1280)[0] == model.RESULT_DONE


def read_hex(path):
    memory = {}
    with open(path) as handle:
        for line in handle:
            address, data = line.split()
            raw = bytes.fromhex(data)
            assert 1 <= len(raw) <= 64, f"{path}: line of {len(raw)} bytes"
            for index, byte in enumerate(raw):
                memory[int(address, 16) + index] = byte
    return memory


def read_image(memory, base, stride, width, height):
    return np.array([[memory[base + y * stride + x] for x in range(width)] for y in range(height)],
                    dtype=np.uint8)


@test
def test_case_files_round_trip():
    with tempfile.TemporaryDirectory() as folder:
        gen_case.main(["translate", "--out", folder, "--width", "40", "--height", "34",
                       "--levels", "2", "--jobs", "2", "--iters", "3,2", "--stride-pad", "16",
                       "--top-buffer", "flow"])
        params = dict(line.split(None, 1) for line in open(os.path.join(folder, "params.txt")))
        assert int(params["jobs"]) == 2 and int(params["expect_result"]) == 0
        memory = read_hex(os.path.join(folder, "mem.hex"))

        descs = []
        for suffix in ("", "_1"):
            lines = [line.split() for line in open(os.path.join(folder, f"desc{suffix}.txt"))]
            assert [int(offset, 16) for offset, _ in lines] == list(model.STAGING_OFFSETS)
            descs.append({int(offset, 16): int(value, 16) for offset, value in lines})

        first = descs[0]
        assert first[model.REG_FLOW_BASE] + first[model.REG_FLOW_STRIDE] * 34 == 1 << 32
        width, height = 40, 34
        prev = read_image(memory, first[model.REG_PREV_BASE], first[model.REG_PREV_STRIDE], width, height)
        new = read_image(memory, first[model.REG_NEW_BASE], first[model.REG_NEW_STRIDE], width, height)
        offset, stride = model.pyramid_offsets(width, height, 2)[1]
        level1 = read_image(memory, first[model.REG_PREV_PYR_BASE] + offset, stride, 20, 17)
        assert np.array_equal(level1, model.pyr_down(prev))

        output = model.run_job([prev, level1], new, first, 2)
        expect = read_hex(os.path.join(folder, "expect_flow.hex"))
        assert len(expect) == 4 * width * height
        base, flow_stride = first[model.REG_FLOW_BASE], first[model.REG_FLOW_STRIDE]
        for y in range(height):
            for x in range(width):
                word = sum(expect[base + y * flow_stride + 4 * x + i] << (8 * i) for i in range(4))
                assert word == int(output["flow"][y, x]), f"flow word ({x}, {y})"
        expect_pyr = read_hex(os.path.join(folder, "expect_pyr.hex"))
        got = read_image(expect_pyr, first[model.REG_NEW_PYR_BASE] + offset, stride, 20, 17)
        assert np.array_equal(got, output["new_pyr"][0])

        second = descs[1]
        assert second[model.REG_PREV_PYR_BASE] == first[model.REG_NEW_PYR_BASE]
        assert second[model.REG_PREV_BASE] == first[model.REG_NEW_BASE]
        # The pyramid of job 1 is built by the engine, so its buffer holds only the fill pattern
        new_pyr = second[model.REG_NEW_PYR_BASE]
        assert all(memory.get(new_pyr + i) == gen_case.FILL_BYTE for i in range(stride * 17))


@test
def test_case_invalid_rules():
    for rule in gen_case.break_rules():
        with tempfile.TemporaryDirectory() as folder:
            gen_case.main(["flat", "--out", folder, "--break", rule])
            params = dict(line.split(None, 1) for line in open(os.path.join(folder, "params.txt")))
            assert int(params["expect_result"]) == model.RESULT_INVALID, rule
            assert os.path.getsize(os.path.join(folder, "expect_flow.hex")) == 0, rule


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

def main():
    passed = failed = known = 0
    for function in TESTS:
        name = function.__name__
        try:
            function()
            outcome = None
        except Exception as error:
            outcome = error
            detail = traceback.format_exc(limit=2) if not isinstance(error, AssertionError) else ""
        if outcome is None:
            passed += 1
            if name in KNOWN_ISSUES:
                print(f"model: {name} passed but is listed as a known issue")
        elif name in KNOWN_ISSUES:
            known += 1
            print(f"model: known issue {name}: {KNOWN_ISSUES[name]} ({outcome})")
        else:
            failed += 1
            print(f"model: FAIL {name}: {outcome}")
            if detail:
                print(detail)
    if known:
        print(f"model: {known} known issue(s) listed above, not counted as failures")
    print(f"model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
