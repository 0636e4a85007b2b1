#!/usr/bin/env python3
"""Floating-point SURF with the engine's geometry: the reference for accuracy and recall."""
import argparse
import math
import sys
from pathlib import Path

import numpy as np

# Detection maps per octave: filter sizes and sample step in pixels
OCTAVES = ((9, 15, 21, 27), (15, 27, 39, 51))
OCTAVE_STEP = (1, 2)
# Scale index -> (octave, map index of the middle filter); store cell sizes
DET_SCALES = ((0, 1), (0, 2), (1, 1), (1, 2))
CELL = (2, 3, 4, 5)
DXY_WEIGHT = 0.912
SIGMA_PER_L = 1.2 / 9

ORI_RADIUS2 = 36
ORI_SIGMA = 2.5
ORI_HAAR_HALF = 2
ORI_BINS = 36
ORI_SECTOR_BINS = 6

DESC_SAMPLES = 24
DESC_SUB = 4
DESC_SUB_SIZE = 9
DESC_SUB_STEP = 5
DESC_SIGMA = 2.5
DESC_WINDOW_SIGMA = 1.5
DESC_LSB = 32767.0

ANGLE_UNITS = 65536


class Point:
    def __init__(self, scale, x, y, sigma, response, lap):
        self.scale, self.x, self.y, self.sigma = scale, x, y, sigma
        self.response, self.lap = response, lap
        self.angle = 0.0
        self.desc = None

    def __repr__(self):
        return (f"Point(scale={self.scale}, x={self.x:.3f}, y={self.y:.3f}, "
                f"sigma={self.sigma:.3f}, angle={self.angle:.4f})")


def clamp(index, top):
    """Integer indices limited to 0..top, cheaper than np.clip on many small arrays."""
    return np.minimum(np.maximum(index, 0), top)


class Integral:
    """Integral image with the border rule: zero above and left, clamped right and below."""

    def __init__(self, img):
        self.height, self.width = img.shape
        self.table = np.zeros((self.height + 1, self.width + 1))
        self.table[1:, 1:] = np.cumsum(np.cumsum(img.astype(float), axis=0), axis=1)

    def at(self, px, py):
        """Integral up to and including pixel (px, py); integer arrays."""
        ix = clamp(np.asarray(px) + 1, self.width)
        iy = clamp(np.asarray(py) + 1, self.height)
        return self.table[iy, ix]

    def box(self, x0, y0, x1, y1):
        """Sum of pixels x0..x1, y0..y1 inclusive."""
        return self.at(x1, y1) - self.at(x0 - 1, y1) - self.at(x1, y0 - 1) + self.at(x0 - 1, y0 - 1)


def hessian(ii, size, xs, ys):
    """Normalized Dxx, Dyy, Dxy of filter size L at pixels xs, ys."""
    lobe = size // 3
    half = (size - 1) // 2
    dxx = (ii.box(xs - half, ys - lobe + 1, xs + half, ys + lobe - 1)
           - 3 * ii.box(xs - lobe // 2, ys - lobe + 1, xs + lobe // 2, ys + lobe - 1))
    dyy = (ii.box(xs - lobe + 1, ys - half, xs + lobe - 1, ys + half)
           - 3 * ii.box(xs - lobe + 1, ys - lobe // 2, xs + lobe - 1, ys + lobe // 2))
    dxy = (ii.box(xs - lobe, ys - lobe, xs - 1, ys - 1) + ii.box(xs + 1, ys + 1, xs + lobe, ys + lobe)
           - ii.box(xs + 1, ys - lobe, xs + lobe, ys - 1) - ii.box(xs - lobe, ys + 1, xs - 1, ys + lobe))
    area = float(size * size)
    return dxx / area, dyy / area, dxy / area


def response_maps(ii, octave):
    """Response and Laplacian sign maps of one octave on its sample lattice, NaN where invalid."""
    step = OCTAVE_STEP[octave]
    # A row and a column of sample positions, broadcast to the lattice by the box sums
    ys = np.arange(0, ii.height, step)[:, None]
    xs = np.arange(0, ii.width, step)[None, :]
    maps, laps = [], []
    for size in OCTAVES[octave]:
        dxx, dyy, dxy = hessian(ii, size, xs, ys)
        resp = dxx * dyy - (DXY_WEIGHT * dxy) ** 2
        half = (size - 1) // 2
        valid = (xs >= half) & (ys >= half) & (xs + half < ii.width) & (ys + half < ii.height)
        maps.append(np.where(valid, resp, np.nan))
        laps.append(dxx + dyy < 0)
    return np.array(maps), np.array(laps)


def detect(img, threshold):
    """Local maxima above threshold with sub-sample refinement, in raster order per scale."""
    ii = Integral(img)
    points = []
    for octave in (0, 1):
        maps, laps = response_maps(ii, octave)
        step = OCTAVE_STEP[octave]
        sizes = OCTAVES[octave]
        for scale, (oct_index, mid) in enumerate(DET_SCALES):
            if oct_index != octave:
                continue
            cube = maps[mid - 1:mid + 2]
            centre = cube[1, 1:-1, 1:-1]
            is_max = np.isfinite(centre) & (centre > max(threshold, 0.0))
            for dz in range(3):
                for dy in range(3):
                    for dx in range(3):
                        if dz == 1 and dy == 1 and dx == 1:
                            continue
                        nb = cube[dz, dy:dy + centre.shape[0], dx:dx + centre.shape[1]]
                        is_max &= np.isfinite(nb) & (centre > nb)
            for r, c in zip(*np.nonzero(is_max)):
                r, c = r + 1, c + 1
                offset, ok = refine(cube, r, c)
                if not ok:
                    continue
                size = sizes[mid] + offset[2] * (sizes[mid + 1] - sizes[mid])
                points.append(Point(scale, (c + offset[0]) * step, (r + offset[1]) * step,
                                    SIGMA_PER_L * size, cube[1, r, c], bool(laps[mid, r, c])))
    return points


def refine(cube, r, c):
    """Offsets (x, y, scale) in samples of the quadratic fit through the 3x3x3 neighbourhood."""
    v = cube[1, r, c]
    gx = (cube[1, r, c + 1] - cube[1, r, c - 1]) / 2
    gy = (cube[1, r + 1, c] - cube[1, r - 1, c]) / 2
    gs = (cube[2, r, c] - cube[0, r, c]) / 2
    hxx = cube[1, r, c + 1] + cube[1, r, c - 1] - 2 * v
    hyy = cube[1, r + 1, c] + cube[1, r - 1, c] - 2 * v
    hss = cube[2, r, c] + cube[0, r, c] - 2 * v
    hxy = (cube[1, r + 1, c + 1] - cube[1, r + 1, c - 1] - cube[1, r - 1, c + 1] + cube[1, r - 1, c - 1]) / 4
    hxs = (cube[2, r, c + 1] - cube[2, r, c - 1] - cube[0, r, c + 1] + cube[0, r, c - 1]) / 4
    hys = (cube[2, r + 1, c] - cube[2, r - 1, c] - cube[0, r + 1, c] + cube[0, r - 1, c]) / 4
    h = np.array([[hxx, hxy, hxs], [hxy, hyy, hys], [hxs, hys, hss]])
    try:
        offset = -np.linalg.solve(h, np.array([gx, gy, gs]))
    except np.linalg.LinAlgError:
        return None, False
    return offset, bool(np.all(np.abs(offset) < 0.5))


class Store:
    """Scaled integral and side-2 Haar grids of one cell size, read with bilinear interpolation."""

    PAD = 48

    def __init__(self, ii, cell):
        self.ii, self.cell = ii, cell
        cols = -(-ii.width // cell)
        rows = -(-ii.height // cell)
        pad = self.PAD
        us = np.arange(-pad, cols + pad)
        vs = np.arange(-pad, rows + pad)
        # Grid point u samples pixel s0 u + s0 - 1, clamped to the frame, zero before it
        px = np.where(us < 0, -1, np.minimum(cell * us + cell - 1, ii.width - 1))
        py = np.where(vs < 0, -1, np.minimum(cell * vs + cell - 1, ii.height - 1))
        self.sii_grid = ii.at(px[None, :], py[:, None])
        g = self.sii_grid
        hx = np.zeros_like(g)
        hy = np.zeros_like(g)
        hx[1:-1, 1:-1] = (g[2:, 2:] - 2 * g[2:, 1:-1] + g[2:, :-2] - g[:-2, 2:] + 2 * g[:-2, 1:-1] - g[:-2, :-2])
        hy[1:-1, 1:-1] = (g[2:, 2:] - 2 * g[1:-1, 2:] + g[:-2, 2:] - g[2:, :-2] + 2 * g[1:-1, :-2] - g[:-2, :-2])
        self.haar_grid = (hx, hy)

    def lookup(self, grid, u, v):
        iu = clamp(np.asarray(u) + self.PAD, grid.shape[1] - 1)
        iv = clamp(np.asarray(v) + self.PAD, grid.shape[0] - 1)
        return grid[iv, iu]

    def sii(self, u, v):
        """Integral at integer grid points: pixel (s0 u + s0 - 1, s0 v + s0 - 1)."""
        return self.lookup(self.sii_grid, u, v)

    def haar(self, u, v):
        """Side-2 Haar pair at integer grid points: right minus left, lower minus upper."""
        return self.lookup(self.haar_grid[0], u, v), self.lookup(self.haar_grid[1], u, v)

    def interp(self, grid, u, v):
        u0, v0 = np.floor(u).astype(int), np.floor(v).astype(int)
        fu, fv = u - u0, v - v0
        return ((1 - fu) * (1 - fv) * self.lookup(grid, u0, v0) + fu * (1 - fv) * self.lookup(grid, u0 + 1, v0)
                + (1 - fu) * fv * self.lookup(grid, u0, v0 + 1) + fu * fv * self.lookup(grid, u0 + 1, v0 + 1))

    def sii_interp(self, u, v):
        return self.interp(self.sii_grid, u, v)

    def haar_interp(self, u, v):
        return self.interp(self.haar_grid[0], u, v), self.interp(self.haar_grid[1], u, v)


def to_grid(coord, cell):
    return (coord + 0.5) / cell - 1


def orientation(store, u, v):
    """Angles in radians of the directions (cos a, sin a) in (x, y), y down the rows, in
    [0, 2 pi), for grid positions u, v (arrays of one length)."""
    offsets = [(i, j) for j in range(-5, 6) for i in range(-5, 6) if i * i + j * j < ORI_RADIUS2]
    di = np.array([o[0] for o in offsets], float)
    dj = np.array([o[1] for o in offsets], float)
    count = len(u)
    h = ORI_HAAR_HALF
    s = store.sii_interp
    pu = np.asarray(u, float)[:, None] + di
    pv = np.asarray(v, float)[:, None] + dj
    right = s(pu + h, pv + h) - s(pu, pv + h) - s(pu + h, pv - h) + s(pu, pv - h)
    left = s(pu, pv + h) - s(pu - h, pv + h) - s(pu, pv - h) + s(pu - h, pv - h)
    lower = s(pu + h, pv + h) - s(pu - h, pv + h) - s(pu + h, pv) + s(pu - h, pv)
    upper = s(pu + h, pv) - s(pu - h, pv) - s(pu + h, pv - h) + s(pu - h, pv - h)
    weight = np.exp(-(di * di + dj * dj) / (2 * ORI_SIGMA ** 2))
    hx, hy = right - left, lower - upper
    angles = np.mod(np.arctan2(hy, hx), 2 * math.pi)
    bins = np.minimum((angles / (2 * math.pi) * ORI_BINS).astype(int), ORI_BINS - 1)
    bins += ORI_BINS * np.arange(count)[:, None]
    bin_x = np.bincount(bins.ravel(), (weight * hx).ravel(), ORI_BINS * count).reshape(count, ORI_BINS)
    bin_y = np.bincount(bins.ravel(), (weight * hy).ravel(), ORI_BINS * count).reshape(count, ORI_BINS)

    # Sector sums added bin by bin, and the first sector of the largest norm wins
    first = np.arange(ORI_BINS)
    sx, sy = bin_x[:, first], bin_y[:, first]
    for m in range(1, ORI_SECTOR_BINS):
        sx = sx + bin_x[:, (first + m) % ORI_BINS]
        sy = sy + bin_y[:, (first + m) % ORI_BINS]
    best = np.argmax(sx * sx + sy * sy, axis=1)
    return np.array([math.atan2(sy[n, k], sx[n, k]) % (2 * math.pi) for n, k in enumerate(best)])


def descriptor(store, u, v, angle, grid_step=0.0):
    """64 floats of unit length per point, in the record's order, for grid positions u, v
    and angles (arrays of one length).

    A nonzero grid_step floors u, v to that step and rounds every sample position to it,
    which compare.py uses to tell position rounding apart from the other arithmetic.
    """
    count = len(u)
    co = np.array([math.cos(a) for a in angle])[:, None, None]
    si = np.array([math.sin(a) for a in angle])[:, None, None]
    u = np.asarray(u, float)[:, None, None]
    v = np.asarray(v, float)[:, None, None]
    k = np.arange(DESC_SAMPLES) - (DESC_SAMPLES - 1) / 2
    a, b = np.meshgrid(k, k)  # a along the point's x axis (columns), b along its y axis (rows)
    if grid_step:
        u, v = np.floor(u / grid_step) * grid_step, np.floor(v / grid_step) * grid_step
    # The point's x axis is (cos, sin) and its y axis (-sin, cos) in (u, v)
    pu = u + a * co - b * si
    pv = v + a * si + b * co
    if grid_step:
        pu = np.floor(pu / grid_step + 0.5) * grid_step
        pv = np.floor(pv / grid_step + 0.5) * grid_step
    hx, hy = store.haar_interp(pu, pv)
    dx = hx * co + hy * si
    dy = hy * co - hx * si
    offset = np.arange(DESC_SUB_SIZE) - (DESC_SUB_SIZE - 1) / 2
    local = np.exp(-offset ** 2 / (2 * DESC_SIGMA ** 2))
    out = np.zeros((count, 64))
    for i in range(DESC_SUB):
        for j in range(DESC_SUB):
            rows = slice(i * DESC_SUB_STEP, i * DESC_SUB_STEP + DESC_SUB_SIZE)
            cols = slice(j * DESC_SUB_STEP, j * DESC_SUB_STEP + DESC_SUB_SIZE)
            w = (np.outer(local, local) * math.exp(-(i - 1.5) ** 2 / (2 * DESC_WINDOW_SIGMA ** 2))
                 * math.exp(-(j - 1.5) ** 2 / (2 * DESC_WINDOW_SIGMA ** 2)))
            sx = (dx[:, rows, cols] * w).reshape(count, -1)
            sy = (dy[:, rows, cols] * w).reshape(count, -1)
            out[:, 16 * i + 4 * j:16 * i + 4 * j + 4] = np.stack(
                (sx.sum(axis=1), sy.sum(axis=1), np.abs(sx).sum(axis=1), np.abs(sy).sum(axis=1)), axis=1)
    # One norm per point, summed as for a point described alone
    for n in range(count):
        norm = np.linalg.norm(out[n])
        if norm > 0:
            out[n] /= norm
    return out


def describe(img, points, upright=False):
    ii = Integral(img)
    for scale, cell in enumerate(CELL):
        chosen = [p for p in points if p.scale == scale]
        if not chosen:
            continue
        store = Store(ii, cell)
        u = np.array([to_grid(p.x, cell) for p in chosen])
        v = np.array([to_grid(p.y, cell) for p in chosen])
        angles = np.zeros(len(chosen)) if upright else orientation(store, u, v)
        for p, angle, desc in zip(chosen, angles, descriptor(store, u, v, angles)):
            p.angle, p.desc = float(angle), desc
    return points


def main():
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    from gen_frames import read_frame
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("frame", help="frame path without suffix")
    parser.add_argument("--threshold", type=float, default=1.0,
                        help="response threshold, the register value divided by 65536")
    parser.add_argument("--upright", action="store_true")
    args = parser.parse_args()
    img, _ = read_frame(args.frame)
    points = describe(img, detect(img, args.threshold), args.upright)
    for p in points:
        print(p)
    return 0


if __name__ == "__main__":
    sys.exit(main())
