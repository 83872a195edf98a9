#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-checks of the integer and float models
# =============================================================================

import contextlib
import io
import os
import shutil
import sys
import tempfile
import traceback
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy              # noqa: E402
import flow_error            # noqa: E402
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
        for top in (255 * 256, 65535):
            samples = rng.integers(0, top + 1, (height, width))
            full = ndimage.convolve(samples, kernel, mode="nearest")
            expected = (full[::2, ::2] + 128) >> 8
            got = model.pyr_down(samples)
            assert got.shape == ((height + 1) // 2, (width + 1) // 2)
            assert got.dtype == np.uint16, f"level dtype {got.dtype}"
            assert np.array_equal(got, expected), f"{width}x{height}, samples to {top}"


@test
def test_pyramid_rounding_by_hand():
    # Output (2, 2) of a 9x9 level takes source columns and rows 2 to 6, no clamping.
    # One sample s at (x 2, y 5) has weight k[0] * k[3] = 4, so S = 4 s and out = (4 s + 128) >> 8.
    for s, want in ((31, 0), (32, 1), (95, 1), (96, 2), (65535, 1024)):
        level = np.zeros((9, 9), dtype=np.int64)
        level[5, 2] = s
        got = model.pyr_down(level)
        assert got[2, 2] == want, f"s {s}: out {got[2, 2]}, expected {want}"
    # The largest sample passes unchanged and never overflows 16 bits
    assert np.all(model.pyr_down(np.full((7, 10), 65535)) == 65535)
    assert np.all(model.pyr_down(np.zeros((7, 10), dtype=np.int64)) == 0)
    try:
        model.pyr_down(np.full((4, 4), 65536))
    except ValueError:
        pass
    else:
        raise AssertionError("a sample above 16 bits must be refused")


@test
def test_pyramid_level1_exact():
    # Level 1 is the exact weighted sum of the frame: pixel 255 at (4, 4) of a 9x9 frame gives
    # 36 * 255 = 9180 at (2, 2) (k[2] * k[2]) and 6 * 255 = 1530 at (1, 2) (k[4] * k[2]), in Q8.8.
    frame = np.zeros((9, 9), dtype=np.uint8)
    frame[4, 4] = 255
    pyramid = model.build_pyramid(frame, 3)
    assert pyramid[0].dtype == np.uint8 and np.array_equal(pyramid[0], frame)
    assert pyramid[1].dtype == np.uint16 and pyramid[1].shape == (5, 5)
    assert pyramid[1][2, 2] == 9180 and pyramid[1][2, 1] == 1530 and pyramid[1][2, 0] == 0
    # Level 2 from the Q8.8 level 1, against a scalar loop with clamped indices
    k = model.BINOMIAL
    level1 = pyramid[1].astype(np.int64)
    for y in range(3):
        for x in range(3):
            s = sum(k[i] * k[j] * int(level1[min(max(2 * y + j - 2, 0), 4), min(max(2 * x + i - 2, 0), 4)])
                    for i in range(5) for j in range(5))
            assert pyramid[2][y, x] == (s + 128) >> 8, f"level 2 ({x}, {y})"
    # Exact on any frame: level 1 equals the convolution of the frame itself, no rounding at all
    from scipy import ndimage
    rng = rng_for("pyramid-exact")
    frame = rng.integers(0, 256, (37, 52)).astype(np.uint8)
    kernel = np.outer(k, k).astype(np.int64)
    exact = ndimage.convolve(frame.astype(np.int64), kernel, mode="nearest")[::2, ::2]
    assert np.array_equal(model.build_pyramid(frame, 2)[1], exact)
    white = model.build_pyramid(np.full((40, 33), 255, dtype=np.uint8), 4)
    assert all(np.all(level == 255 * 256) for level in white[1:])


@test
def test_pyramid_extremes():
    for value in (0, 255):
        image = np.full((31, 45), value, dtype=np.uint8)
        assert np.all(model.pyr_down(model.frame_samples(image)) == 256 * value)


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
    i2 = rng.integers(0, 65536, (height, width))
    for spread in (64, 700, 32768):
        wu = rng.integers(-spread, spread, (height, width))
        wv = rng.integers(-spread, spread, (height, width))
        wu = np.clip(wu, -32768, 32767)
        wv = np.clip(wv, -32768, 32767)
        j = model.warp(i2, wu, wv)
        ys, xs = np.mgrid[0:height, 0:width]
        sample = ndimage.map_coordinates(i2.astype(np.float64), [ys + wv / 128.0, xs + wu / 128.0],
                                         order=1, mode="nearest")
        assert j.min() >= 0 and j.max() <= 65535
        error = np.abs(j - sample).max()
        assert error <= 0.5 + 1e-6, f"spread {spread}: error {error}"


@test
def test_warp_by_hand():
    # One row [0, s]; flow wu = 1 (1/128 px) at pixel 0: fx = 1, fy = 0, so P = 127 * 128 * 0 + 1 * 128 * s
    # and J = (128 s + 8192) >> 14: s = 63 gives 0, s = 64 gives 1 (half up), s = 192 gives 2.
    for s, want in ((63, 0), (64, 1), (191, 1), (192, 2), (65535, 512)):
        i2 = np.array([[0, s]] * 2)
        j = model.warp(i2, np.array([[1, 0]] * 2), np.zeros((2, 2), dtype=np.int64))
        assert j[0, 0] == want, f"s {s}: J {j[0, 0]}, expected {want}"
    # Half a pixel right of grey 1.0 and grey 2.0 in Q8.8: 384 (1.5 grey)
    i2 = np.array([[256, 512, 768]] * 2)
    j = model.warp(i2, np.full((2, 3), 64), np.zeros((2, 3), dtype=np.int64))
    assert list(j[0]) == [384, 640, 768], f"J {list(j[0])}"
    # A Q8.8 sample is kept whole at zero flow, and the top sample never overflows
    rng = rng_for("warp-hand")
    i2 = rng.integers(0, 65536, (5, 6))
    assert np.array_equal(model.warp(i2, np.zeros((5, 6), dtype=np.int64), np.zeros((5, 6), dtype=np.int64)),
                          i2)
    top = np.full((5, 6), 65535)
    assert np.all(model.warp(top, rng.integers(-300, 300, (5, 6)), rng.integers(-300, 300, (5, 6))) == 65535)
    # Outside the level the texels are clamped: far left and above gives I2(0, 0)
    j = model.warp(i2, np.full((5, 6), -32768), np.full((5, 6), -32768))
    assert np.all(j == i2[0, 0])


@test
def test_gradients_scalar():
    rng = rng_for("gradients")
    height, width = 6, 9
    for trial in range(4):
        if trial < 2:
            i1 = rng.choice([0, 65535, 17 * 256 + 3, 200 * 256, 31, 32, 33], (height, width))
            j = rng.choice([0, 65535, 65280, 3, 511, 32], (height, width))
        else:
            i1 = rng.integers(0, 65536, (height, width))
            j = rng.integers(0, 65536, (height, width))
        ex, ey, et = model.gradients(i1, j)
        for y in range(height):
            for x in range(width):
                xp, yp = min(x + 1, width - 1), min(y + 1, height - 1)

                def a(px, py):
                    return int(i1[py, px])

                def b(px, py):
                    return int(j[py, px])

                gx = a(xp, y) - a(x, y) + a(xp, yp) - a(x, yp) + b(xp, y) - b(x, y) + b(xp, yp) - b(x, yp)
                gy = a(x, yp) - a(x, y) + a(xp, yp) - a(xp, y) + b(x, yp) - b(x, y) + b(xp, yp) - b(xp, y)
                gt = b(x, y) - a(x, y) + b(xp, y) - a(xp, y) + b(x, yp) - a(x, yp) + b(xp, yp) - a(xp, yp)
                want = tuple(s_sat(s_rnd(g, 6), 13) for g in (gx, gy, gt))
                assert (ex[y, x], ey[y, x], et[y, x]) == want, f"trial {trial} ({x}, {y})"
        assert min(ex.min(), ey.min(), et.min()) >= -4096 and max(ex.max(), ey.max(), et.max()) <= 4095


@test
def test_gradient_rounding_by_hand():
    # A = [[0, s], [0, 0]], B = 0: at (0, 0) Gx = s, Gy = -s, Gt = -s, rounded by 6 bits half up.
    for s, want_x, want_y in ((31, 0, 0), (32, 1, 0), (33, 1, -1), (95, 1, -1), (96, 2, -1), (97, 2, -2)):
        a = np.array([[0, s], [0, 0]])
        ex, ey, et = model.gradients(a, np.zeros((2, 2), dtype=np.int64))
        assert (ex[0, 0], ey[0, 0], et[0, 0]) == (want_x, want_y, want_y), \
            f"s {s}: {(ex[0, 0], ey[0, 0], et[0, 0])}, expected {(want_x, want_y, want_y)}"
    # Rounding by 6 bits on single sums, both signs
    g = np.array([-97, -96, -33, -32, 0, 31, 32, 262111, 262112, 262140, -262140])
    assert list(model.round_gradient(g)) == [-2, -1, -1, 0, 0, 0, 1, 4095, 4095, 4095, -4096]


@test
def test_gradient_saturation():
    # A = B = [[0, 65535], [0, 65535]]: Gx = 4 * 65535 = 262140 at x = 0, rnd gives 4096, saturated to 4095
    a = np.array([[0, 65535], [0, 65535]])
    stats = {}
    ex, ey, et = model.gradients(a, a, stats)
    assert ex[0, 0] == 4095 and ex[1, 0] == 4095 and ex[0, 1] == 0, f"Ex {ex.tolist()}"
    assert np.all(ey == 0) and np.all(et == 0)
    assert stats["grad_sat"] == 2 and stats["grad_extreme"] == 2, f"stats {stats}"
    # The same step downwards is -4096, inside 13 bits, not saturated
    stats = {}
    ex, _, _ = model.gradients(a[:, ::-1].copy(), a[:, ::-1].copy(), stats)
    assert ex[0, 0] == -4096, f"Ex {ex.tolist()}"
    assert stats["grad_sat"] == 0 and stats["grad_extreme"] == 2, f"stats {stats}"
    # Gt saturates as well: B all 65535, A zero gives Gt = 262140
    stats = {}
    _, _, et = model.gradients(np.zeros((2, 2), dtype=np.int64), np.full((2, 2), 65535), stats)
    assert np.all(et == 4095) and stats["grad_sat"] == 4 and stats["grad_extreme"] == 0


@test
def test_gradient_saturation_unreachable_in_jobs():
    # In a job B = J never exceeds 255 * 256 (frames and built levels), while A of a stored previous
    # level can be any 16-bit value. Every 2x2 block of such extremes stays within 4088, unsaturated.
    values_a = (0, 65535)
    values_b = (0, 65280)
    peak = 0
    for code in range(256):
        bits = [(code >> n) & 1 for n in range(8)]
        a = np.array([[values_a[bits[0]], values_a[bits[1]]], [values_a[bits[2]], values_a[bits[3]]]])
        b = np.array([[values_b[bits[4]], values_b[bits[5]]], [values_b[bits[6]], values_b[bits[7]]]])
        stats = {}
        ex, ey, et = model.gradients(a, b, stats)
        assert stats["grad_sat"] == 0, f"block {code} saturates"
        peak = max(peak, int(np.abs(ex).max()), int(np.abs(ey).max()))
    assert peak == 4088, f"largest gradient {peak}"


@test
def test_gradient_range_reached():
    i1 = model.frame_samples(np.array([[0, 255], [0, 255]], dtype=np.uint8))
    j = np.array([[0, 65280], [0, 65280]])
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
    assert np.array_equal(model.level_samples(i1, 0), 256 * first.astype(np.int64))
    cu, cv, _ = model.run_level(i1[2], i2[2], np.zeros((12, 16), dtype=np.int64),
                                np.zeros((12, 16), dtype=np.int64), 25600, 2)
    assert np.array_equal(cu, output["levels"][2][0])
    wu, wv = model.upsample(output["levels"][1][0], output["levels"][1][1], 64, 48)
    fu, fv, records = model.run_level(256 * first.astype(np.int64), 256 * second.astype(np.int64),
                                      wu, wv, 25600, 5)
    assert np.array_equal(fu, u) and np.array_equal(fv, v)
    assert np.array_equal(records, output["records"][0])
    assert [level.shape for level in output["new_pyr"]] == [(24, 32), (12, 16)]
    assert all(level.dtype == np.uint16 for level in output["new_pyr"])
    assert np.array_equal(output["new_pyr"][0], i2[1]) and np.array_equal(output["new_pyr"][1], i2[2])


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
    samples = 256 * frame.astype(np.int64)
    assert np.array_equal(output["new_pyr"][1], model.pyr_down(model.pyr_down(samples)))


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
    samples = model.frame_samples(image.astype(np.uint8))
    int_ex, int_ey, int_et = model.gradients(samples, samples)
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


def read_samples(memory, base, stride, width, height):
    # 16-bit little-endian samples
    return np.array([[memory[base + y * stride + 2 * x] | memory[base + y * stride + 2 * x + 1] << 8
                      for x in range(width)] for y in range(height)], dtype=np.int64)


@test
def test_pyramid_layout():
    # Stride R16(2 W_l), levels packed from offset 0 (Interface Datasheet 5.2)
    assert model.pyramid_size(1280, 800, 3) == 512_000 + 128_000
    assert model.pyramid_offsets(1280, 800, 3) == {1: (0, 1280), 2: (512_000, 640)}
    # 1001x17: W1 501, H1 9, stride R16(1002) = 1008; W2 251, H2 5, stride R16(502) = 512
    assert model.pyramid_offsets(1001, 17, 3) == {1: (0, 1008), 2: (9072, 512)}
    assert model.pyramid_size(1001, 17, 3) == 9072 + 2560
    # 1920x1080, four levels: 1920 * 540 + 960 * 270 + 480 * 135
    assert model.pyramid_size(1920, 1080, 4) == 1_036_800 + 259_200 + 64_800
    assert model.pyramid_offsets(1920, 1080, 4)[3] == (1_036_800 + 259_200, 480)
    # 17x16 two levels: W1 9, stride R16(18) = 32, H1 8
    assert model.pyramid_size(17, 16, 2) == 256
    assert model.pyramid_size(640, 480, 1) == 0 and model.pyramid_offsets(640, 480, 1) == {}
    # The buffer-end rule uses the 16-bit size: 64x64, three levels, 64 * 32 + 32 * 16 = 2560 bytes
    assert model.pyramid_size(64, 64, 3) == 2560
    for name, offset in (("prev_pyr", model.REG_PREV_PYR_BASE), ("new_pyr", model.REG_NEW_PYR_BASE)):
        regs = base_regs()
        regs[offset] = (1 << 32) - 2560
        assert model.validate(regs, 3, 1280)[0] == model.RESULT_DONE, f"{name} may end at 2^32"
        regs[offset] += 16
        assert model.validate(regs, 3, 1280)[0] == model.RESULT_INVALID, f"{name} ends past 2^32"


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
        # Level 1 (20x17) of the previous frame: 16-bit samples, stride R16(40) = 48, padding 0xA5
        offset, stride = model.pyramid_offsets(width, height, 2)[1]
        assert (offset, stride) == (0, 48)
        pyr_base = first[model.REG_PREV_PYR_BASE]
        level1 = read_samples(memory, pyr_base + offset, stride, 20, 17)
        assert np.array_equal(level1, model.pyr_down(256 * prev.astype(np.int64)))
        assert level1.max() > 255, "level 1 must be stored in Q8.8"
        assert all(memory[pyr_base + y * stride + x] == gen_case.PAD_BYTE
                   for y in range(17) for x in range(40, 48)), "row padding of the level"
        assert not any(pyr_base + 17 * stride + i in memory for i in range(64)), "preload past the pyramid"

        output = model.run_job([prev, level1], new, first, 2)
        expect = read_hex(os.path.join(folder, "expect_flow.hex"))
        assert len(expect) == 4 * width * height
        base, flow_stride = first[model.REG_FLOW_BASE], first[model.REG_FLOW_STRIDE]
        for y in range(height):
            for x in range(width):
                word = sum(expect[base + y * flow_stride + 4 * x + i] << (8 * i) for i in range(4))
                assert word == int(output["flow"][y, x]), f"flow word ({x}, {y})"
        expect_pyr = read_hex(os.path.join(folder, "expect_pyr.hex"))
        assert len(expect_pyr) == 2 * 20 * 17, f"expect_pyr lists {len(expect_pyr)} bytes"
        got = read_samples(expect_pyr, first[model.REG_NEW_PYR_BASE] + offset, stride, 20, 17)
        assert np.array_equal(got, output["new_pyr"][0])

        second = descs[1]
        assert second[model.REG_PREV_PYR_BASE] == first[model.REG_NEW_PYR_BASE]
        assert second[model.REG_PREV_BASE] == first[model.REG_NEW_BASE]
        # The pyramid of job 1 is built by the engine, so its buffer holds only the fill pattern
        new_pyr = second[model.REG_NEW_PYR_BASE]
        assert all(memory.get(new_pyr + i) == gen_case.FILL_BYTE for i in range(stride * 17))
        assert memory.get(new_pyr + stride * 17) != gen_case.FILL_BYTE
        expect_pyr = read_hex(os.path.join(folder, "expect_pyr_1.hex"))
        got = read_samples(expect_pyr, new_pyr, stride, 20, 17)
        third = scenes.frames(scenes.with_overrides(scenes.get_scene("translate"), width=40, height=34,
                                                    levels=2), 40, 34, 3)[2]
        assert np.array_equal(got, model.build_pyramid(third, 2)[1])


@test
def test_case_three_levels_layout():
    # Pyramid-only job of 66x70, three levels: level 1 is 33x35 with stride R16(66) = 80 at offset 0,
    # level 2 is 17x18 with stride R16(34) = 48 at offset 80 * 35 = 2800, 2800 + 48 * 18 = 3664 bytes
    with tempfile.TemporaryDirectory() as folder:
        gen_case.main(["noise", "--out", folder, "--width", "66", "--height", "70", "--levels", "3",
                       "--pyramid-only", "--placement", "packed"])
        params = dict(line.split(None, 1) for line in open(os.path.join(folder, "params.txt")))
        assert int(params["expect_result"]) == model.RESULT_DONE
        lines = [line.split() for line in open(os.path.join(folder, "desc.txt"))]
        regs = {int(offset, 16): int(value, 16) for offset, value in lines}
        memory = read_hex(os.path.join(folder, "mem.hex"))
        frame = read_image(memory, regs[model.REG_NEW_BASE], regs[model.REG_NEW_STRIDE], 66, 70)
        expect = read_hex(os.path.join(folder, "expect_pyr.hex"))
        assert len(expect) == 2 * (33 * 35 + 17 * 18)
        base = regs[model.REG_NEW_PYR_BASE]
        pyramid = model.build_pyramid(frame, 3)
        assert np.array_equal(read_samples(expect, base, 80, 33, 35), pyramid[1])
        assert np.array_equal(read_samples(expect, base + 2800, 48, 17, 18), pyramid[2])
        # The whole buffer and no more is preloaded with the fill pattern
        assert all(memory.get(base + i) == gen_case.FILL_BYTE for i in range(3664))
        assert memory.get(base + 3664) != gen_case.FILL_BYTE


@test
def test_case_invalid_rules():
    for rule in gen_case.break_rules():
        with tempfile.TemporaryDirectory() as folder:
            gen_case.main(["flat", "--out", folder, "--break", rule])
            params = dict(line.split(None, 1) for line in open(os.path.join(folder, "params.txt")))
            assert int(params["expect_result"]) == model.RESULT_INVALID, rule
            assert os.path.getsize(os.path.join(folder, "expect_flow.hex")) == 0, rule


# -----------------------------------------------------------------------------
# Flow error of an engine dump
# -----------------------------------------------------------------------------

def run_flow_error(argv):
    out = io.StringIO()
    with contextlib.redirect_stdout(out):
        code = flow_error.main(argv)
    return code, out.getvalue()


def flow_error_case(folder, alpha2, iters):
    # Two-job case, the dump of the model flow of job 1 and the model flow itself
    case = os.path.join(folder, f"case_{alpha2}_{iters}")
    gen_case.main(["translate", "--out", case, "--levels", "3", "--iters", str(iters), "--jobs", "2",
                   "--alpha2", str(alpha2)])
    dump = os.path.join(folder, f"model_{alpha2}_{iters}.flow")
    code, text = run_flow_error(["--case", case, "--model-dump", dump])
    assert code == 0, text
    frames = scenes.frames(scenes.get_scene("translate"), 64, 64, 3)
    output = model.run_job(model.build_pyramid(frames[1], 3), frames[2],
                           {"width": 64, "height": 64, "alpha2": alpha2, "iters": [iters] * 3}, 3)
    return case, dump, frames, output["levels"][0]


@test
def test_flow_error_on_model_flow():
    with tempfile.TemporaryDirectory() as folder:
        for alpha2, iters in ((25600, 16), (3000, 4)):
            case, dump, frames, (u, v) = flow_error_case(folder, alpha2, iters)

            # The dump is the model flow of the last job, (v << 16) | u, one pixel a line in raster order
            lines = open(dump).read().split("\n")
            assert len(lines) == 64 * 64 + 1 and lines[-1] == ""
            for index in (0, 1, 64, 4095):
                y, x = divmod(index, 64)
                word = ((int(v[y, x]) & 0xFFFF) << 16) | (int(u[y, x]) & 0xFFFF)
                assert lines[index] == f"{word:08x}", f"dump line {index}"

            # Figures against an independent float64 run of the same frames, ALPHA2 and counts
            ref_u, ref_v = sgof_float.run_job(frames[1], frames[2], alpha2, [iters] * 3, 3)
            error = np.hypot(u / 128.0 - ref_u, v / 128.0 - ref_v)
            meets = error.mean() <= 0.03 and error.max() <= 0.25
            code, text = run_flow_error(["--case", case, "--flow", dump, "--targets"])
            want = (f"flow_error: translate mean {error.mean():.4f} px max {error.max():.4f} px "
                    f"(targets mean 0.03 max 0.25): {'PASS' if meets else 'FAIL'}")
            assert text.strip() == want, f"{text!r} against {want!r}"
            assert code == (0 if meets else 1), f"exit {code}"
            if alpha2 == 25600:
                assert meets, "the model flow of this case meets the targets"

        # Half a pixel more at one pixel misses the max target
        case, dump, _, (u, v) = flow_error_case(folder, 25600, 16)
        lines = open(dump).read().splitlines()
        bad = list(lines)
        y, x = 40, 30
        word = ((int(v[y, x]) & 0xFFFF) << 16) | ((int(u[y, x]) + 64) & 0xFFFF)
        bad[y * 64 + x] = f"{word:08x}"
        broken = os.path.join(folder, "broken.flow")
        open(broken, "w").write("\n".join(bad) + "\n")
        code, text = run_flow_error(["--case", case, "--flow", broken, "--targets"])
        assert code == 1 and text.rstrip().endswith("FAIL"), text
        code, text = run_flow_error(["--case", case, "--flow", broken])
        assert code == 0 and text.rstrip().endswith("FAIL"), "without --targets a miss is reported only"

        # u and v swapped misses the targets
        swapped = [f"{(int(t, 16) >> 16) | ((int(t, 16) & 0xFFFF) << 16):08x}" for t in lines]
        open(broken, "w").write("\n".join(swapped) + "\n")
        code, text = run_flow_error(["--case", case, "--flow", broken, "--targets"])
        assert code == 1, text


@test
def test_flow_error_refuses_bad_input():
    with tempfile.TemporaryDirectory() as folder:
        case = os.path.join(folder, "case")
        gen_case.main(["translate", "--out", case, "--levels", "3", "--iters", "2"])
        dump = os.path.join(folder, "model.flow")
        assert run_flow_error(["--case", case, "--model-dump", dump])[0] == 0
        lines = open(dump).read().splitlines()
        broken = os.path.join(folder, "broken.flow")
        variants = {
            "short": lines[:-1],
            "long": lines + ["00000000"],
            "bad digit": ["0000000g"] + lines[1:],
            "prefix": ["0x000000"] + lines[1:],
            "seven digits": ["0000000"] + lines[1:],
            "two words": [lines[0] + " " + lines[1]] + lines[2:],
            "blank inside": lines[:10] + [""] + lines[10:],
        }
        for name, content in variants.items():
            open(broken, "w").write("\n".join(content) + "\n")
            code, text = run_flow_error(["--case", case, "--flow", broken])
            assert code == 2 and "ERROR" in text, f"{name}: exit {code}, {text!r}"
        code, _ = run_flow_error(["--case", case, "--flow", os.path.join(folder, "none.flow")])
        assert code == 2, "a missing dump"
        for name in ("mem.hex", "params.txt", "desc.txt"):
            copy = os.path.join(folder, "copy")
            shutil.copytree(case, copy)
            os.remove(os.path.join(copy, name))
            code, text = run_flow_error(["--case", copy, "--flow", dump])
            assert code == 2, f"case without {name}: exit {code}, {text!r}"
            shutil.rmtree(copy)
        # A frame byte missing from mem.hex
        copy = os.path.join(folder, "copy")
        shutil.copytree(case, copy)
        mem_lines = open(os.path.join(copy, "mem.hex")).read().splitlines()
        open(os.path.join(copy, "mem.hex"), "w").write("\n".join(mem_lines[1:]) + "\n")
        code, text = run_flow_error(["--case", copy, "--flow", dump])
        assert code == 2 and "mem.hex" in text, text
        # A case whose last job computes no flow
        only = os.path.join(folder, "only")
        gen_case.main(["translate", "--out", only, "--levels", "3", "--pyramid-only"])
        code, text = run_flow_error(["--case", only, "--flow", dump])
        assert code == 2, text


# -----------------------------------------------------------------------------
# Scenes of the targets
# -----------------------------------------------------------------------------

TARGET_SCENES = ("perf_translate", "acc_translate", "acc_rotate", "acc_zoom", "acc_mixed",
                 "perf_rotate_4deg", "perf_noise_pair")


@test
def test_target_scenes_full_size():
    for name in TARGET_SCENES:
        scene = scenes.get_scene(name)
        assert (scene.width, scene.height, scene.levels) == (1280, 800, 3), name
    first, second = scenes.frames(scenes.get_scene("perf_noise_pair"), 1280, 800, 2)
    assert first.dtype == np.uint8 and first.min() == 0 and first.max() == 255
    assert np.count_nonzero(first == second) < 0.01 * first.size, "noise frames must differ"
    correlation = np.corrcoef(first.ravel().astype(np.float64), second.ravel().astype(np.float64))[0, 1]
    assert abs(correlation) < 0.01, f"noise frames correlate by {correlation:.3f}"


@test
def test_target_scenes_reduced():
    # Every target scene at 160x100, three levels, with the perf options of gen_case
    with tempfile.TemporaryDirectory() as folder:
        for name in TARGET_SCENES:
            case = os.path.join(folder, name)
            gen_case.main([name, "--out", case, "--width", "160", "--height", "100", "--iters", "16",
                           "--max-width", "1280"])
            params = dict(line.split(None, 1) for line in open(os.path.join(case, "params.txt")))
            assert params["scene"].strip() == name and int(params["expect_result"]) == model.RESULT_DONE
            assert (int(params["width"]), int(params["height"]), int(params["pyr_levels"])) == (160, 100, 3)
            expect_pyr = read_hex(os.path.join(case, "expect_pyr.hex"))
            assert len(expect_pyr) == 2 * (80 * 50 + 40 * 25), name


@test
def test_motion_range_option():
    out = io.StringIO()
    with contextlib.redirect_stdout(out):
        code = accuracy.main(["--motion-range", "--width", "160", "--height", "100", "--step", "1",
                              "--limit", "2"])
    text = out.getvalue()
    assert code == 0 and "motion range: tracked up to 2.00 px" in text, text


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
