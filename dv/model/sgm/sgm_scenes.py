#!/usr/bin/env python3
# =============================================================================
# sgm_scenes.py : synthetic stereo pairs with ground truth
# =============================================================================

import hashlib
import math
from dataclasses import dataclass, field, replace

import numpy as np

TEXTURE_MEAN    = 128.0
TEXTURE_STD     = 40.0
OCTAVE_SIGMAS   = (1.0, 2.0, 4.0, 8.0)
OCTAVE_WEIGHTS  = (0.5, 1.0, 1.0, 1.0)
MARGIN          = 8
NOISE_SIGMA     = 1.5
RIGHT_GAIN      = 0.92
RIGHT_OFFSET    = 9.0
FLAT_LEVEL      = 128


def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode("utf-8")).digest()[:8], "little")


def rng_of(name):
    return np.random.default_rng(seed_of(name))


# -----------------------------------------------------------------------------
# Scene table
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Plane:
    # d = ndisp * (base + slope_x * x / (W-1) + slope_y * y / (H-1)) + extra
    base: float
    extra: float
    slope_x: float = 0.0
    slope_y: float = 0.0
    box: tuple = None           # (x0, x1, y0, y1) as fractions of W and H, None for the whole frame
    faint: tuple = None         # low-contrast patch on the surface, fractions as for box
    faint_contrast: float = 1.0


@dataclass(frozen=True)
class Scene:
    name: str
    kind: str
    seed_name: str
    note: str
    planes: tuple = field(default_factory=tuple)
    noise: float = NOISE_SIGMA
    gain: float = RIGHT_GAIN
    offset: float = RIGHT_OFFSET


SCENES = {scene.name: scene for scene in [
    # Quality set
    Scene("plane", "planes", "texture-a", "textured fronto-parallel plane",
          planes=(Plane(0.375, 0.3),)),
    Scene("slant", "planes", "texture-b", "slanted plane, disparity ramp across the frame",
          planes=(Plane(0.08, 0.2, slope_x=0.6),)),
    Scene("box", "planes", "texture-c", "foreground box over a background plane",
          planes=(Plane(0.2, 0.4), Plane(0.55, 0.7, box=(0.35, 0.7, 0.25, 0.75)))),
    Scene("low_texture", "planes", "texture-d", "plane with a low-texture patch",
          planes=(Plane(0.3, 0.55, slope_y=0.1, faint=(0.3, 0.7, 0.3, 0.7), faint_contrast=0.1),)),

    # Corner-case inputs
    Scene("flat", "flat", "flat", "one grey level in both frames", noise=0.0, gain=1.0, offset=0.0),
    Scene("noise", "noise", "noise-a", "independent uniform noise frames", noise=0.0, gain=1.0, offset=0.0),
    Scene("max_cost", "max_cost", "noise-b",
          "uniform noise, right frame the left shifted by NDISP/4, path terms near 48 + P2",
          noise=0.0, gain=1.0, offset=0.0),
]}

QUALITY_SCENES = ("plane", "slant", "box", "low_texture")


def get_scene(name, seed_name=None):
    if name not in SCENES:
        raise KeyError(f"unknown scene {name}, known: {', '.join(SCENES)}")
    scene = SCENES[name]
    return replace(scene, seed_name=seed_name) if seed_name else scene


# -----------------------------------------------------------------------------
# Texture
# -----------------------------------------------------------------------------

def gaussian_blur(image, sigma):
    radius = int(math.ceil(4 * sigma))
    taps = np.exp(-0.5 * (np.arange(-radius, radius + 1) / sigma) ** 2)
    taps /= taps.sum()
    padded = np.pad(image, radius, mode="reflect")
    rows = np.zeros((padded.shape[0], image.shape[1]))
    for i, tap in enumerate(taps):
        rows += tap * padded[:, i:i + image.shape[1]]
    out = np.zeros(image.shape)
    for i, tap in enumerate(taps):
        out += tap * rows[i:i + image.shape[0], :]
    return out


def make_texture(name, grid_height, grid_width):
    rng = rng_of(name)
    total = np.zeros((grid_height, grid_width))
    for sigma, weight in zip(OCTAVE_SIGMAS, OCTAVE_WEIGHTS):
        octave = gaussian_blur(rng.standard_normal((grid_height, grid_width)), sigma)
        total += weight * octave / octave.std()
    return TEXTURE_MEAN + TEXTURE_STD * total / total.std()


def keys_weights(t):
    # Keys cubic convolution, a = -0.5, taps at offsets -1, 0, 1, 2
    t2 = t * t
    t3 = t2 * t
    return (-0.5 * t3 + t2 - 0.5 * t,
            1.5 * t3 - 2.5 * t2 + 1.0,
            -1.5 * t3 + 2.0 * t2 + 0.5 * t,
            0.5 * t3 - 0.5 * t2)


def sample_row(grid, row, xs):
    # Cubic interpolation along x of one grid row
    x0 = np.floor(xs).astype(np.int64)
    weights = keys_weights(xs - x0)
    out = np.zeros(xs.shape)
    for i in range(4):
        out += weights[i] * grid[row, np.clip(x0 + i - 1, 0, grid.shape[1] - 1)]
    return out


def inside(box, xs, ys, width, height):
    if box is None:
        return np.ones(np.broadcast(xs, ys).shape, dtype=bool)
    x0, x1, y0, y1 = box
    return (xs >= x0 * width) & (xs < x1 * width) & (ys >= y0 * height) & (ys < y1 * height)


# -----------------------------------------------------------------------------
# Plane scenes
# -----------------------------------------------------------------------------

def plane_coefficients(plane, width, height, ndisp):
    # d = alpha + beta x + gamma y in pixels
    beta = ndisp * plane.slope_x / max(width - 1, 1)
    gamma = ndisp * plane.slope_y / max(height - 1, 1)
    return ndisp * plane.base + plane.extra, beta, gamma


def render_planes(scene, width, height, ndisp):
    ys = np.arange(height, dtype=np.float64)[:, None]
    xs = np.arange(width, dtype=np.float64)[None, :]
    grid_width = width + ndisp + 2 * MARGIN
    grid_height = height
    planes = scene.planes
    coefficients = [plane_coefficients(plane, width, height, ndisp) for plane in planes]
    textures = [make_texture(f"{scene.seed_name}:plane{k}", grid_height, grid_width)
                for k in range(len(planes))]

    def shade(k, xl, y_index):
        plane = planes[k]
        value = sample_row(textures[k], y_index, xl + MARGIN)
        if plane.faint is not None:
            factor = np.where(inside(plane.faint, xl, float(y_index), width, height),
                              plane.faint_contrast, 1.0)
            value = TEXTURE_MEAN + factor * (value - TEXTURE_MEAN)
        return value

    # Left view: the front plane at each pixel, later planes in front
    owner = np.zeros((height, width), dtype=np.int64)
    for k, plane in enumerate(planes):
        owner = np.where(inside(plane.box, xs, ys, width, height), k, owner)
    truth = np.zeros((height, width))
    for k, (alpha, beta, gamma) in enumerate(coefficients):
        truth = np.where(owner == k, alpha + beta * xs + gamma * ys, truth)
    left = np.zeros((height, width))
    for y in range(height):
        for k in range(len(planes)):
            columns = np.nonzero(owner[y] == k)[0]
            if columns.size:
                left[y, columns] = shade(k, columns.astype(np.float64), y)

    # Right view: right pixel xr sees plane point xl = (xr + alpha + gamma y) / (1 - beta)
    right = np.zeros((height, width))
    right_owner = np.full((height, width), -1, dtype=np.int64)
    right_disp = np.full((height, width), -np.inf)
    for y in range(height):
        for k, (alpha, beta, gamma) in enumerate(coefficients):
            xl = (xs[0] + alpha + gamma * y) / (1.0 - beta)
            disparity = alpha + beta * xl + gamma * y
            covers = inside(planes[k].box, xl, float(y), width, height) & (disparity > right_disp[y])
            if np.any(covers):
                right_owner[y, covers] = k
                right_disp[y, covers] = disparity[covers]
                right[y, covers] = shade(k, xl[covers], y)
    if np.any(right_owner < 0):
        raise AssertionError(f"scene {scene.name}: right view has pixels that see no plane")

    # Occlusion: the matching right position is off the frame or shows another plane
    xr = xs - truth
    seen_owner = right_owner_at(scene, coefficients, xr, ys, width, height)
    occluded = (xr < 0) | (seen_owner != owner)
    return left, right, truth, occluded


def right_owner_at(scene, coefficients, xr, ys, width, height):
    # Front plane of the right view at the continuous position xr
    best = np.full(xr.shape, -np.inf)
    owner = np.full(xr.shape, -1, dtype=np.int64)
    for k, (alpha, beta, gamma) in enumerate(coefficients):
        xl = (xr + alpha + gamma * ys) / (1.0 - beta)
        disparity = alpha + beta * xl + gamma * ys
        covers = inside(scene.planes[k].box, xl, ys, width, height) & (disparity > best)
        owner = np.where(covers, k, owner)
        best = np.where(covers, disparity, best)
    return owner


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------

def quantize(image):
    return np.clip(np.floor(image + 0.5), 0, 255).astype(np.uint8)


def make_pair(scene, width, height, ndisp):
    """Return (left, right, truth, occluded); truth and occluded are None where unknown."""
    if width < 1 or height < 1:
        raise ValueError("frame size must be at least 1x1")
    if scene.kind == "planes":
        left, right, truth, occluded = render_planes(scene, width, height, ndisp)
        noise_left = rng_of(f"{scene.seed_name}:noise-left").standard_normal((height, width))
        noise_right = rng_of(f"{scene.seed_name}:noise-right").standard_normal((height, width))
        left = quantize(left + scene.noise * noise_left)
        right = quantize(scene.gain * right + scene.offset + scene.noise * noise_right)
        return left, right, truth, occluded
    if scene.kind == "flat":
        frame = np.full((height, width), FLAT_LEVEL, dtype=np.uint8)
        return frame, frame.copy(), None, None
    if scene.kind == "noise":
        left = rng_of(f"{scene.seed_name}:left").integers(0, 256, (height, width)).astype(np.uint8)
        right = rng_of(f"{scene.seed_name}:right").integers(0, 256, (height, width)).astype(np.uint8)
        return left, right, None, None
    if scene.kind == "max_cost":
        shift = ndisp // 4
        strip = rng_of(f"{scene.seed_name}:strip").integers(0, 256, (height, width + shift)).astype(np.uint8)
        left = strip[:, :width].copy()
        right = strip[:, shift:].copy()
        return left, right, None, None
    raise ValueError(f"unknown scene kind {scene.kind}")


def truth_words(truth):
    return np.floor(16.0 * truth + 0.5).astype(np.int64)
