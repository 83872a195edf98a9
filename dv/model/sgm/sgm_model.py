#!/usr/bin/env python3
# =============================================================================
# sgm_model.py : bit-exact model of a stereo engine job
# =============================================================================

import numpy as np

CENSUS_RADIUS = 3
CENSUS_SIDE   = 2 * CENSUS_RADIUS + 1
CENSUS_CENTRE = CENSUS_SIDE * CENSUS_RADIUS + CENSUS_RADIUS
COST_MAX      = 48
OPERAND_MAX   = 255
SUM_MAX       = 700
LANES         = 16
DISP_MIN      = 32
DISP_MAX      = 128
PENALTY_MAX   = 127
LR_MAX_TOP    = 3
SUBPIXEL      = 16
INVALID_WORD  = 0xFFFF

PATHS = ("left", "top_left", "top", "top_right")


# -----------------------------------------------------------------------------
# Parameter checks
# -----------------------------------------------------------------------------

def check_params(ndisp, p1, p2, lr_max, max_disp=DISP_MAX):
    if ndisp % LANES or not DISP_MIN <= ndisp <= max_disp:
        raise ValueError(f"NDISP {ndisp} is not a multiple of {LANES} from {DISP_MIN} to {max_disp}")
    if not 1 <= p1 <= p2 <= PENALTY_MAX:
        raise ValueError(f"penalties P1 {p1}, P2 {p2} break 1 <= P1 <= P2 <= {PENALTY_MAX}")
    if not 0 <= lr_max <= LR_MAX_TOP:
        raise ValueError(f"LR_MAX {lr_max} is outside 0 to {LR_MAX_TOP}")


# -----------------------------------------------------------------------------
# Census and cost
# -----------------------------------------------------------------------------

def census_bit(n):
    return n if n < CENSUS_CENTRE else n - 1


def census(frame):
    frame = np.asarray(frame, dtype=np.uint8)
    height, width = frame.shape
    padded = np.pad(frame, CENSUS_RADIUS, mode="edge")
    out = np.zeros((height, width), dtype=np.uint64)
    for n in range(CENSUS_SIDE * CENSUS_SIDE):
        if n == CENSUS_CENTRE:
            continue
        row, col = divmod(n, CENSUS_SIDE)
        neighbour = padded[row:row + height, col:col + width]
        out |= (neighbour < frame).astype(np.uint64) << np.uint64(census_bit(n))
    return out


def cost_volume(left_census, right_census, ndisp):
    height, width = left_census.shape
    cost = np.full((height, width, ndisp), COST_MAX, dtype=np.uint8)
    for d in range(min(ndisp, width)):
        cost[:, d:, d] = np.bitwise_count(left_census[:, d:] ^ right_census[:, :width - d])
    return cost


# -----------------------------------------------------------------------------
# Path aggregation
# -----------------------------------------------------------------------------

def path_step(previous, cost, p1, p2):
    # previous and cost are [pixel, d] int16
    minimum = previous.min(axis=1, keepdims=True)
    best = previous.copy()
    np.minimum(best[:, 1:], np.minimum(previous[:, :-1] + p1, OPERAND_MAX), out=best[:, 1:])
    np.minimum(best[:, :-1], np.minimum(previous[:, 1:] + p1, OPERAND_MAX), out=best[:, :-1])
    np.minimum(best, np.minimum(minimum + p2, OPERAND_MAX), out=best)
    return cost + best - minimum


def aggregate_path(cost, path, p1, p2):
    height, width, _ = cost.shape
    out = np.empty(cost.shape, dtype=np.uint8)

    if path == "left":
        previous = cost[:, 0, :].astype(np.int16)
        out[:, 0, :] = previous
        for x in range(1, width):
            previous = path_step(previous, cost[:, x, :].astype(np.int16), p1, p2)
            out[:, x, :] = previous
    else:
        previous = cost[0].astype(np.int16)
        out[0] = previous
        for y in range(1, height):
            row = cost[y].astype(np.int16)
            if path == "top":
                current = path_step(previous, row, p1, p2)
            elif path == "top_left":
                current = row.copy()
                current[1:] = path_step(previous[:-1], row[1:], p1, p2)
            elif path == "top_right":
                current = row.copy()
                current[:-1] = path_step(previous[1:], row[:-1], p1, p2)
            else:
                raise ValueError(f"unknown path {path}")
            out[y] = current
            previous = current

    if out.max() > COST_MAX + p2:
        raise AssertionError(f"path {path}: L exceeds 48 + P2")
    return out


def aggregate(cost, p1, p2, keep_paths=False):
    sums = np.zeros(cost.shape, dtype=np.uint16)
    paths = {}
    for path in PATHS:
        terms = aggregate_path(cost, path, p1, p2)
        sums += terms
        if keep_paths:
            paths[path] = terms
    return sums, paths


# -----------------------------------------------------------------------------
# Disparity selection
# -----------------------------------------------------------------------------

def left_disparity(sums):
    ndisp = sums.shape[2]
    best = sums.argmin(axis=2)

    # Sums at d*-1, d*, d*+1
    def at(index):
        return np.take_along_axis(sums, index[:, :, None], axis=2)[:, :, 0].astype(np.int32)

    a = at(np.clip(best - 1, 0, ndisp - 1))
    b = at(best)
    c = at(np.clip(best + 1, 0, ndisp - 1))

    # Subpixel offset
    inner = (best > 0) & (best < ndisp - 1)
    den = a + c - 2 * b
    num = a - c
    if np.any(inner & ((den < 1) | (np.abs(num) > den))):
        raise AssertionError("subpixel: den < 1 or |num| > den at an interior minimum")
    quotient = (SUBPIXEL * np.abs(num)) // np.where(inner, den, 1)
    offset = np.where(inner, np.sign(num) * ((quotient + 1) >> 1), 0)
    return best.astype(np.int32), offset.astype(np.int32)


def right_disparity(sums):
    height, width, ndisp = sums.shape
    best_sum = np.full((height, width), SUM_MAX + 1, dtype=np.int32)
    best = np.zeros((height, width), dtype=np.int32)
    for d in range(min(ndisp, width)):
        candidate = sums[:, d:, d]
        held = best_sum[:, :width - d]
        better = candidate < held
        held[better] = candidate[better]
        best[:, :width - d][better] = d
    return best


def output_words(best, offset, right, lr_en, lr_max):
    width = best.shape[1]
    xs = np.arange(width, dtype=np.int32)[None, :]
    invalid = best > xs
    if lr_en:
        column = np.clip(xs - best, 0, width - 1)
        partner = np.take_along_axis(right, column, axis=1)
        invalid |= np.abs(best - partner) > lr_max
    words = np.where(invalid, INVALID_WORD, SUBPIXEL * best + offset)
    return words.astype(np.uint16), invalid


# -----------------------------------------------------------------------------
# Whole job
# -----------------------------------------------------------------------------

def run_job(left, right, ndisp, p1, p2, lr_en=True, lr_max=1, keep_paths=False, max_disp=DISP_MAX):
    check_params(ndisp, p1, p2, lr_max, max_disp)
    left = np.asarray(left, dtype=np.uint8)
    right = np.asarray(right, dtype=np.uint8)
    if left.shape != right.shape or left.ndim != 2:
        raise ValueError("left and right frames must be 2-D and of one size")

    left_census = census(left)
    right_census = census(right)
    cost = cost_volume(left_census, right_census, ndisp)
    sums, paths = aggregate(cost, p1, p2, keep_paths)
    best, offset = left_disparity(sums)
    right_disp = right_disparity(sums)
    words, invalid = output_words(best, offset, right_disp, lr_en, lr_max)
    return {
        "left_census":  left_census,
        "right_census": right_census,
        "cost":         cost,
        "paths":        paths,
        "sums":         sums,
        "disparity":    best,
        "offset":       offset,
        "right":        right_disp,
        "invalid":      invalid,
        "words":        words,
    }

