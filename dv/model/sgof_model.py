# =============================================================================
# sgof_model.py : bit-exact integer model of one job
# =============================================================================

import numpy as np

BAYER = np.array([[0, 8, 2, 10],
                  [12, 4, 14, 6],
                  [3, 11, 1, 9],
                  [15, 7, 13, 5]], dtype=np.int64)

BINOMIAL = (1, 4, 6, 4, 1)

ITERS_MIN    = 1
ITERS_MAX    = 64
HEIGHT_MAX   = 4095
COARSEST_MIN = 16
ALPHA2_MASK  = (1 << 24) - 1

# Sample and gradient formats (algorithm sections 2, 3.2, 3.3)
PIXEL_MAX      = 255
SAMPLE_FRAC    = 8
SAMPLE_MAX     = (1 << 16) - 1      # unsigned Q8.8
SAMPLE_BYTES   = 2                  # bytes of a stored pyramid sample, little-endian
GRAD_SHIFT     = 6                  # Gx, Gy, Gt (8 fractional bits) to Ex, Ey, Et (4)
GRAD_BITS      = 13
FRAME_GRAD_MAX = 4080               # largest abs(Ex) that samples up to 256 * 255 give

RESULT_DONE         = 0
RESULT_INVALID      = 1
RESULT_BUS_ERROR    = 2
RESULT_WINDOW_ERROR = 3
RESULT_ABORTED      = 4

# Staging register offsets
REG_PREV_BASE     = 0x040
REG_PREV_STRIDE   = 0x044
REG_NEW_BASE      = 0x048
REG_NEW_STRIDE    = 0x04C
REG_PREV_PYR_BASE = 0x050
REG_NEW_PYR_BASE  = 0x054
REG_FLOW_BASE     = 0x058
REG_FLOW_STRIDE   = 0x05C
REG_WORK_BASE     = 0x060
REG_SIZE          = 0x064
REG_ALPHA2        = 0x068
REG_ITERS         = 0x06C
REG_TAG           = 0x070

STAGING_OFFSETS = tuple(range(0x040, 0x074, 4))


# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------

def _i64(a):
    return np.asarray(a, dtype=np.int64)


def rnd(a, k):
    return (_i64(a) + (1 << (k - 1))) >> k


def sat(a, n):
    return np.clip(_i64(a), -(1 << (n - 1)), (1 << (n - 1)) - 1)


def to_signed(a, n):
    a = _i64(a) & ((1 << n) - 1)
    return a - ((a >> (n - 1)) << n)


def _count(stats, key, mask):
    if stats is not None:
        stats[key] = stats.get(key, 0) + int(np.count_nonzero(mask))


def level_sizes(width, height, levels):
    sizes = [(width, height)]
    for _ in range(1, levels):
        w, h = sizes[-1]
        sizes.append(((w + 1) // 2, (h + 1) // 2))
    return sizes


def r16(n):
    return (n + 15) // 16 * 16


# -----------------------------------------------------------------------------
# Pyramid
# -----------------------------------------------------------------------------

def frame_samples(frame):
    # Level 0 as the engine reads it: 256 * frame, unsigned Q8.8
    frame = _i64(frame)
    if frame.size and (frame.min() < 0 or frame.max() > PIXEL_MAX):
        raise ValueError("frame pixel outside 0..255")
    return frame << SAMPLE_FRAC


def _check_samples(level, what):
    level = _i64(level)
    if level.size and (level.min() < 0 or level.max() > SAMPLE_MAX):
        raise ValueError(f"{what} sample outside 0..65535 (Q8.8)")
    return level


def pyr_down(samples):
    # One pyramid step on Q8.8 samples, result Q8.8 (uint16)
    img = _check_samples(samples, "pyramid input")
    height, width = img.shape
    kernel = _i64(BINOMIAL)

    # Horizontal then vertical taps on clamped source indices
    xs = np.arange((width + 1) // 2)
    rows = np.zeros((height, xs.size), dtype=np.int64)
    for i in range(5):
        rows += kernel[i] * img[:, np.clip(2 * xs + i - 2, 0, width - 1)]

    ys = np.arange((height + 1) // 2)
    total = np.zeros((ys.size, xs.size), dtype=np.int64)
    for j in range(5):
        total += kernel[j] * rows[np.clip(2 * ys + j - 2, 0, height - 1), :]

    return ((total + 128) >> 8).astype(np.uint16)


def build_pyramid(frame, levels):
    # Level 0 is the 8-bit frame (uint8), levels 1 and up are Q8.8 samples (uint16)
    samples = frame_samples(frame)
    pyramid = [np.asarray(frame).astype(np.uint8)]
    for _ in range(1, levels):
        pyramid.append(pyr_down(samples))
        samples = pyramid[-1]
    return pyramid


def level_samples(pyramid, level):
    # Q8.8 samples of one level of a pyramid as build_pyramid returns it
    if level == 0:
        return frame_samples(pyramid[0])
    return _check_samples(pyramid[level], f"level {level}")


# -----------------------------------------------------------------------------
# Initial flow
# -----------------------------------------------------------------------------

def upsample(cu, cv, width, height, stats=None):
    cu = _i64(cu)
    cv = _i64(cv)
    coarse_height, coarse_width = cu.shape
    x = np.arange(width)
    y = np.arange(height)
    x0 = x >> 1
    y0 = y >> 1
    x1 = np.minimum(x0 + (x & 1), coarse_width - 1)
    y1 = np.minimum(y0 + (y & 1), coarse_height - 1)

    def one(c):
        s = (c[np.ix_(y0, x0)] + c[np.ix_(y0, x1)]
             + c[np.ix_(y1, x0)] + c[np.ix_(y1, x1)])
        wide = rnd(s, 1)
        out = sat(wide, 16)
        _count(stats, "upsample_sat", out != wide)
        return out

    return one(cu), one(cv)


# -----------------------------------------------------------------------------
# Warp
# -----------------------------------------------------------------------------

def warp(i2, wu, wv):
    # i2 in Q8.8, result J in Q8.8
    i2 = _check_samples(i2, "I2")
    height, width = i2.shape
    ygrid, xgrid = np.mgrid[0:height, 0:width].astype(np.int64)
    big_x = xgrid * 128 + _i64(wu)
    big_y = ygrid * 128 + _i64(wv)
    ix = big_x >> 7
    iy = big_y >> 7
    fx = big_x & 127
    fy = big_y & 127
    xa = np.clip(ix, 0, width - 1)
    xb = np.clip(ix + 1, 0, width - 1)
    ya = np.clip(iy, 0, height - 1)
    yb = np.clip(iy + 1, 0, height - 1)
    p = ((128 - fx) * (128 - fy) * i2[ya, xa] + fx * (128 - fy) * i2[ya, xb]
         + (128 - fx) * fy * i2[yb, xa] + fx * fy * i2[yb, xb])
    return (p + 8192) >> 14


# -----------------------------------------------------------------------------
# Gradients
# -----------------------------------------------------------------------------

def _shift_edge(a, dx, dy):
    # Sample (min(x+dx, W-1), min(y+dy, H-1)) for dx, dy in {0, 1}
    height, width = a.shape
    xs = np.minimum(np.arange(width) + dx, width - 1)
    ys = np.minimum(np.arange(height) + dy, height - 1)
    return a[np.ix_(ys, xs)]


def gradient_sums(i1, j):
    # Exact Gx, Gy, Gt of Q8.8 samples A = I1 and B = J, 19 signed bits
    a = _check_samples(i1, "I1")
    b = _check_samples(j, "J")
    a00, a10, a01, a11 = (_shift_edge(a, 0, 0), _shift_edge(a, 1, 0),
                          _shift_edge(a, 0, 1), _shift_edge(a, 1, 1))
    b00, b10, b01, b11 = (_shift_edge(b, 0, 0), _shift_edge(b, 1, 0),
                          _shift_edge(b, 0, 1), _shift_edge(b, 1, 1))
    gx = a10 - a00 + a11 - a01 + b10 - b00 + b11 - b01
    gy = a01 - a00 + a11 - a10 + b01 - b00 + b11 - b10
    gt = b00 - a00 + b10 - a10 + b01 - a01 + b11 - a11
    return gx, gy, gt


def round_gradient(g):
    return sat(rnd(g, GRAD_SHIFT), GRAD_BITS)


def gradients(i1, j, stats=None):
    # Ex, Ey, Et = sat(rnd(G, 6), 13) from Q8.8 I1 and J
    sums = gradient_sums(i1, j)
    out = tuple(round_gradient(g) for g in sums)
    if stats is not None:
        wide = [rnd(g, GRAD_SHIFT) for g in sums]
        _count(stats, "grad_sat", (out[0] != wide[0]) | (out[1] != wide[1]) | (out[2] != wide[2]))
        _count(stats, "grad_extreme", (np.abs(out[0]) >= FRAME_GRAD_MAX)
               | (np.abs(out[1]) >= FRAME_GRAD_MAX))
    return out


# -----------------------------------------------------------------------------
# Reciprocal and invariant terms
# -----------------------------------------------------------------------------

def recip_table():
    return [(2 * (1 << 19) + (129 + 2 * i)) // (2 * (129 + 2 * i)) for i in range(64)]


_RECIP_TABLE = np.array(recip_table(), dtype=np.int64)


def msb_index(d):
    d = _i64(d)
    e = np.zeros_like(d)
    for bit in range(1, 32):
        e = np.where(d >= (1 << bit), bit, e)
    return e


def recip(d):
    d = _i64(d)
    if np.any(d < 1) or np.any(d >= (1 << 26)):
        raise ValueError("reciprocal input out of range 1..2^26-1")
    e = msb_index(d)
    n = d << (25 - e)
    i = (n >> 19) & 63
    q = (n >> 10) & 0xFFFF
    y0 = _RECIP_TABLE[i]
    p = q * y0
    dd = ((1 << 28) - p) >> 11
    y1 = y0 * dd
    s = np.clip((y1 + (1 << 16)) >> 17, 1024, 2047)
    return e, s - 1024


def alpha2_stored(alpha2):
    alpha2 = int(alpha2) & ALPHA2_MASK
    return alpha2 if alpha2 else 1


def invariants(ex, ey, et, wu, wv, alpha2):
    ex = _i64(ex)
    ey = _i64(ey)
    c = sat(rnd(128 * _i64(et) - ex * _i64(wu) - ey * _i64(wv), 6), 23)
    d = alpha2_stored(alpha2) + ex * ex + ey * ey
    e, m = recip(d)
    return c, e, m


def pack_record(ex, ey, c, e, m):
    ex = _i64(ex) & 0x1FFF
    ey = _i64(ey) & 0x1FFF
    c = _i64(c) & 0x7FFFFF
    m = _i64(m) & 0x3FF
    e = _i64(e) & 0x1F
    rec = (ex.astype(np.uint64)
           | (ey.astype(np.uint64) << np.uint64(13))
           | (c.astype(np.uint64) << np.uint64(26))
           | (m.astype(np.uint64) << np.uint64(49))
           | (e.astype(np.uint64) << np.uint64(59)))
    return rec


def unpack_record(rec):
    rec = np.asarray(rec, dtype=np.uint64)

    def field(lsb, width):
        return ((rec >> np.uint64(lsb)) & np.uint64((1 << width) - 1)).astype(np.int64)

    ex = to_signed(field(0, 13), 13)
    ey = to_signed(field(13, 13), 13)
    c = to_signed(field(26, 23), 23)
    m = field(49, 10)
    e = field(59, 5)
    return ex, ey, c, e, m


# -----------------------------------------------------------------------------
# Jacobi iteration
# -----------------------------------------------------------------------------

def dither(width, height, k):
    ys = (np.arange(height) + k) & 3
    xs = (np.arange(width) + (k >> 2)) & 3
    return BAYER[np.ix_(ys, xs)]


def neighbour_sum(u):
    padded = np.pad(_i64(u), 1, mode="edge")
    north = padded[:-2, 1:-1]
    south = padded[2:, 1:-1]
    west = padded[1:-1, :-2]
    east = padded[1:-1, 2:]
    diagonal = padded[:-2, :-2] + padded[:-2, 2:] + padded[2:, :-2] + padded[2:, 2:]
    return 2 * (north + south + west + east) + diagonal


def neighbour_average(u):
    return rnd(neighbour_sum(u) * 87381, 16)


def jacobi(u, v, ex, ey, c, e, m, k, stats=None):
    ex = _i64(ex)
    ey = _i64(ey)
    e = _i64(e)
    m = _i64(m)
    height, width = ex.shape

    # Neighbour averages
    ug = neighbour_average(u)
    vg = neighbour_average(v)
    ub = sat(rnd(ug, 4), 16)
    vb = sat(rnd(vg, 4), 16)

    # Correction
    nr = ex * ub + ey * vb + 64 * _i64(c)
    product = nr * (1024 + m)
    up_shift = np.maximum(4 - e, 0)
    down_shift = np.maximum(e - 4, 0)
    half = np.where(down_shift > 0, np.left_shift(1, np.maximum(down_shift - 1, 0)), 0)
    t_wide = np.where(e <= 4, product << up_shift, (product + half) >> down_shift)
    t = sat(t_wide, 32)
    cu_wide = rnd(ex * t, 11)
    cv_wide = rnd(ey * t, 11)
    cu = sat(cu_wide, 20)
    cv = sat(cv_wide, 20)

    # Dithered rounding to Q8.7
    d = dither(width, height, k)
    u_wide = (ug - cu + d) >> 4
    v_wide = (vg - cv + d) >> 4
    u_next = sat(u_wide, 16)
    v_next = sat(v_wide, 16)

    if stats is not None:
        _count(stats, "t_shift_up", e < 4)
        _count(stats, "t_sat", t != t_wide)
        _count(stats, "corr_sat", (cu != cu_wide) | (cv != cv_wide))
        _count(stats, "flow_sat", (u_next != u_wide) | (v_next != v_wide))
    return u_next, v_next


# -----------------------------------------------------------------------------
# Level and job
# -----------------------------------------------------------------------------

def level_terms(i1, i2, wu, wv, alpha2, stats=None):
    # i1, i2 are the Q8.8 samples of the level
    j = warp(i2, wu, wv)
    ex, ey, et = gradients(i1, j, stats)
    c, e, m = invariants(ex, ey, et, wu, wv, alpha2)
    return ex, ey, c, e, m


def run_level(i1, i2, wu, wv, alpha2, iters, stats=None):
    # i1, i2 are the Q8.8 samples of the level (level_samples)
    ex, ey, c, e, m = level_terms(i1, i2, wu, wv, alpha2, stats)
    records = pack_record(ex, ey, c, e, m)
    if stats is not None:
        height, width = ex.shape
        ygrid, xgrid = np.mgrid[0:height, 0:width]
        big_x = xgrid * 128 + _i64(wu)
        big_y = ygrid * 128 + _i64(wv)
        _count(stats, "warp_outside", (big_x < 0) | (big_y < 0) | (big_x > 128 * (width - 1))
               | (big_y > 128 * (height - 1)))
        _count(stats, "alpha2_only", (ex == 0) & (ey == 0))
    u = _i64(wu).copy()
    v = _i64(wv).copy()
    for k in range(1, iters + 1):
        u, v = jacobi(u, v, ex, ey, c, e, m, k, stats)
    return u, v, records


def flow_words(u, v):
    return ((_i64(u) & 0xFFFF) | ((_i64(v) & 0xFFFF) << 16)).astype(np.uint32)


def split_flow_words(words):
    words = _i64(np.asarray(words, dtype=np.uint32))
    return to_signed(words, 16), to_signed(words >> 16, 16)


def normalize_desc(desc):
    # Accept either a field dict or a staging register dict keyed by offset
    if REG_SIZE in desc:
        regs = {offset: int(desc.get(offset, 0)) & 0xFFFFFFFF for offset in STAGING_OFFSETS}
        iters_reg = regs[REG_ITERS]
        return {
            "width":        regs[REG_SIZE] & 0xFFFF,
            "height":       regs[REG_SIZE] >> 16,
            "alpha2":       regs[REG_ALPHA2] & ALPHA2_MASK,
            "iters":        [(iters_reg >> (8 * level)) & 0x7F for level in range(4)],
            "tag":          regs[REG_TAG] & 0xFFFF,
            "pyramid_only": bool((regs[REG_TAG] >> 16) & 1),
        }
    out = dict(desc)
    out.setdefault("pyramid_only", False)
    out.setdefault("tag", 0)
    out.setdefault("alpha2", 0)
    iters = list(out.get("iters", []))
    out["iters"] = (iters + [0, 0, 0, 0])[:4]
    return out


def run_job(prev_pyr, new_frame, desc, pyr_levels, stats=None):
    desc = normalize_desc(desc)
    new_frame = np.asarray(new_frame)
    height, width = new_frame.shape
    if (width, height) != (desc["width"], desc["height"]):
        raise ValueError("frame shape does not match the descriptor size")

    new_pyr = build_pyramid(new_frame, pyr_levels)
    result = {"new_pyr": new_pyr[1:], "flow": None, "levels": {}, "records": {}}
    if desc["pyramid_only"]:
        return result

    if len(prev_pyr) < pyr_levels:
        raise ValueError("previous pyramid has fewer levels than PYR_LEVELS")

    u = v = None
    for level in range(pyr_levels - 1, -1, -1):
        i1 = level_samples(prev_pyr, level)
        i2 = level_samples(new_pyr, level)
        level_height, level_width = i2.shape
        if i1.shape != i2.shape:
            raise ValueError(f"level {level} of the previous pyramid has the wrong size")
        if u is None:
            wu = np.zeros((level_height, level_width), dtype=np.int64)
            wv = np.zeros_like(wu)
        else:
            wu, wv = upsample(u, v, level_width, level_height, stats)
        u, v, records = run_level(i1, i2, wu, wv, desc["alpha2"], desc["iters"][level], stats)
        result["levels"][level] = (u, v)
        result["records"][level] = records

    result["flow"] = flow_words(u, v)
    return result


# -----------------------------------------------------------------------------
# Buffers and descriptor checks
# -----------------------------------------------------------------------------

def pyramid_stride(level_width):
    return r16(SAMPLE_BYTES * level_width)


def pyramid_size(width, height, levels):
    # Bytes of a pyramid buffer: levels 1 and up, two bytes a sample, rows padded to 16
    sizes = level_sizes(width, height, levels)
    return sum(pyramid_stride(w) * h for w, h in sizes[1:])


def pyramid_offsets(width, height, levels):
    offsets = {}
    offset = 0
    for level, (w, h) in enumerate(level_sizes(width, height, levels)):
        if level == 0:
            continue
        offsets[level] = (offset, pyramid_stride(w))
        offset += pyramid_stride(w) * h
    return offsets


def work_size(width, height, levels):
    sizes = level_sizes(width, height, levels)
    total = r16(8 * width) * height
    for w, h in sizes[1:]:
        total += r16(4 * w) * h
    return total


def buffers(desc_regs, levels):
    regs = desc_regs
    width = regs[REG_SIZE] & 0xFFFF
    height = regs[REG_SIZE] >> 16
    pyramid_only = bool((regs[REG_TAG] >> 16) & 1)
    out = {
        "new":     (regs[REG_NEW_BASE], regs[REG_NEW_STRIDE] * height),
        "new_pyr": (regs[REG_NEW_PYR_BASE], pyramid_size(width, height, levels)),
    }
    if not pyramid_only:
        out.update({
            "prev":     (regs[REG_PREV_BASE], regs[REG_PREV_STRIDE] * height),
            "prev_pyr": (regs[REG_PREV_PYR_BASE], pyramid_size(width, height, levels)),
            "flow":     (regs[REG_FLOW_BASE], regs[REG_FLOW_STRIDE] * height),
            "work":     (regs[REG_WORK_BASE], work_size(width, height, levels)),
        })
    return out


def validate(desc_regs, pyr_levels, max_width):
    regs = {offset: int(desc_regs.get(offset, 0)) & 0xFFFFFFFF for offset in STAGING_OFFSETS}
    width = regs[REG_SIZE] & 0xFFFF
    height = regs[REG_SIZE] >> 16
    pyramid_only = bool((regs[REG_TAG] >> 16) & 1)
    reasons = []

    # Size and coarsest level
    if width > max_width:
        reasons.append("width above MAX_WIDTH")
    if height > HEIGHT_MAX:
        reasons.append("height above 4095")
    scale = 1 << (pyr_levels - 1)
    if -(-width // scale) < COARSEST_MIN or -(-height // scale) < COARSEST_MIN:
        reasons.append("coarsest level below 16x16")

    # Iteration counts
    if not pyramid_only:
        for level in range(pyr_levels):
            count = (regs[REG_ITERS] >> (8 * level)) & 0x7F
            if not ITERS_MIN <= count <= ITERS_MAX:
                reasons.append(f"iteration count of level {level} is {count}")

    # Alignment and strides
    if pyramid_only:
        aligned = [REG_NEW_BASE, REG_NEW_STRIDE, REG_NEW_PYR_BASE]
    else:
        aligned = [REG_PREV_BASE, REG_PREV_STRIDE, REG_NEW_BASE, REG_NEW_STRIDE,
                   REG_PREV_PYR_BASE, REG_NEW_PYR_BASE, REG_FLOW_BASE, REG_FLOW_STRIDE,
                   REG_WORK_BASE]
    for offset in aligned:
        if regs[offset] % 16:
            reasons.append(f"register {offset:03x} not a multiple of 16")
    if regs[REG_NEW_STRIDE] < width:
        reasons.append("NEW_STRIDE below the width")
    if not pyramid_only:
        if regs[REG_PREV_STRIDE] < width:
            reasons.append("PREV_STRIDE below the width")
        if regs[REG_FLOW_STRIDE] < 4 * width:
            reasons.append("FLOW_STRIDE below four times the width")

    # Buffer ends
    for name, (base, size) in buffers(regs, pyr_levels).items():
        if base + size > (1 << 32):
            reasons.append(f"{name} buffer ends past 2^32")

    return (RESULT_INVALID if reasons else RESULT_DONE), reasons
