# =============================================================================
# sgof_float.py : float64 reference of the flow algorithm
# =============================================================================

import numpy as np

FLOW_SCALE = 128.0


def quantize_flow(a):
    return np.floor(a * FLOW_SCALE + 0.5) / FLOW_SCALE


# -----------------------------------------------------------------------------
# Pyramid
# -----------------------------------------------------------------------------

def pyr_down(img):
    img = np.asarray(img, dtype=np.float64)
    height, width = img.shape
    kernel = np.array([1.0, 4.0, 6.0, 4.0, 1.0]) / 16.0
    xs = np.arange((width + 1) // 2)
    ys = np.arange((height + 1) // 2)
    rows = sum(kernel[i] * img[:, np.clip(2 * xs + i - 2, 0, width - 1)] for i in range(5))
    return sum(kernel[j] * rows[np.clip(2 * ys + j - 2, 0, height - 1), :] for j in range(5))


def build_pyramid(frame, levels):
    pyramid = [np.asarray(frame, dtype=np.float64)]
    for _ in range(1, levels):
        pyramid.append(pyr_down(pyramid[-1]))
    return pyramid


# -----------------------------------------------------------------------------
# Level operators
# -----------------------------------------------------------------------------

def upsample(cu, cv, width, height):
    coarse_height, coarse_width = cu.shape
    x = np.arange(width)
    y = np.arange(height)
    x0 = x >> 1
    y0 = y >> 1
    x1 = np.minimum(x0 + (x & 1), coarse_width - 1)
    y1 = np.minimum(y0 + (y & 1), coarse_height - 1)

    def one(c):
        return 0.5 * (c[np.ix_(y0, x0)] + c[np.ix_(y0, x1)] + c[np.ix_(y1, x0)] + c[np.ix_(y1, x1)])

    return one(cu), one(cv)


def warp(i2, wu, wv):
    i2 = np.asarray(i2, dtype=np.float64)
    height, width = i2.shape
    ys, xs = np.mgrid[0:height, 0:width].astype(np.float64)
    px = xs + wu
    py = ys + wv
    ix = np.floor(px).astype(np.int64)
    iy = np.floor(py).astype(np.int64)
    fx = px - ix
    fy = py - iy
    xa = np.clip(ix, 0, width - 1)
    xb = np.clip(ix + 1, 0, width - 1)
    ya = np.clip(iy, 0, height - 1)
    yb = np.clip(iy + 1, 0, height - 1)
    return ((1 - fx) * (1 - fy) * i2[ya, xa] + fx * (1 - fy) * i2[ya, xb]
            + (1 - fx) * fy * i2[yb, xa] + fx * fy * i2[yb, xb])


def _shift_edge(a, dx, dy):
    height, width = a.shape
    xs = np.minimum(np.arange(width) + dx, width - 1)
    ys = np.minimum(np.arange(height) + dy, height - 1)
    return a[np.ix_(ys, xs)]


def gradients(i1, j):
    a = np.asarray(i1, dtype=np.float64)
    b = np.asarray(j, dtype=np.float64)
    a00, a10, a01, a11 = (_shift_edge(a, 0, 0), _shift_edge(a, 1, 0),
                          _shift_edge(a, 0, 1), _shift_edge(a, 1, 1))
    b00, b10, b01, b11 = (_shift_edge(b, 0, 0), _shift_edge(b, 1, 0),
                          _shift_edge(b, 0, 1), _shift_edge(b, 1, 1))
    ex = (a10 - a00 + a11 - a01 + b10 - b00 + b11 - b01) / 4.0
    ey = (a01 - a00 + a11 - a10 + b01 - b00 + b11 - b10) / 4.0
    et = (b00 - a00 + b10 - a10 + b01 - a01 + b11 - a11) / 4.0
    return ex, ey, et


def neighbour_average(u):
    padded = np.pad(u, 1, mode="edge")
    sides = padded[:-2, 1:-1] + padded[2:, 1:-1] + padded[1:-1, :-2] + padded[1:-1, 2:]
    corners = padded[:-2, :-2] + padded[:-2, 2:] + padded[2:, :-2] + padded[2:, 2:]
    return (2.0 * sides + corners) / 12.0


# -----------------------------------------------------------------------------
# Level and job
# -----------------------------------------------------------------------------

def run_level(i1, i2, wu, wv, alpha2, iters, quantize=False):
    ex, ey, et = gradients(i1, warp(i2, wu, wv))
    c = et - ex * wu - ey * wv
    d = alpha2 / 256.0 + ex * ex + ey * ey
    u = wu.copy()
    v = wv.copy()
    for _ in range(iters):
        ub = neighbour_average(u)
        vb = neighbour_average(v)
        t = (ex * ub + ey * vb + c) / d
        u = ub - ex * t
        v = vb - ey * t
        if quantize:
            u = quantize_flow(u)
            v = quantize_flow(v)
    return u, v


def run_job(prev_frame, new_frame, alpha2, iters, levels, quantize=False,
            prev_pyramid=None, new_pyramid=None):
    alpha2 = int(alpha2) & 0xFFFFFF or 1
    if prev_pyramid is None:
        prev_pyramid = build_pyramid(prev_frame, levels)
    if new_pyramid is None:
        new_pyramid = build_pyramid(new_frame, levels)

    u = v = None
    for level in range(levels - 1, -1, -1):
        i1 = np.asarray(prev_pyramid[level], dtype=np.float64)
        i2 = np.asarray(new_pyramid[level], dtype=np.float64)
        height, width = i2.shape
        if u is None:
            wu = np.zeros((height, width))
            wv = np.zeros((height, width))
        else:
            wu, wv = upsample(u, v, width, height)
            if quantize:
                wu = quantize_flow(wu)
                wv = quantize_flow(wv)
        u, v = run_level(i1, i2, wu, wv, alpha2, iters[level], quantize)
    return u, v
