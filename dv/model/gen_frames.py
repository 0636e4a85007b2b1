#!/usr/bin/env python3
"""Synthetic test frames: blobs, gratings and textures, optionally warped by a known homography.

Each frame is written as <out>.hex (one byte per line, row-major, for $readmemh) and
<out>.txt, a sidecar of "key value..." lines: width, height, kind, seed, homography
(nine numbers, row-major, mapping reference-frame pixel coordinates into this frame)
and reference (the name of the unwarped frame, or "none").
"""
import argparse
import math
import os
import sys
from pathlib import Path

# One BLAS thread, as in compare.py
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

KINDS = ("blobs", "grating", "texture", "mixed", "flat")
# Tile side in pixels for the blob search of render
TILE = 16


def make_scene(kind, width, height, seed):
    """Return a list of primitives in reference-frame pixel coordinates."""
    rng = np.random.default_rng(seed)
    scene = {"background": float(rng.uniform(60, 110)), "blobs": [], "gratings": []}
    area = width * height
    if kind in ("blobs", "mixed"):
        for _ in range(max(4, area // 900)):
            scene["blobs"].append((rng.uniform(-8, width + 8), rng.uniform(-8, height + 8),
                                   rng.uniform(1.5, 9.0), rng.uniform(-90, 90)))
    if kind in ("texture", "mixed"):
        for _ in range(max(16, area // 60)):
            scene["blobs"].append((rng.uniform(-6, width + 6), rng.uniform(-6, height + 6),
                                   rng.uniform(0.8, 3.5), rng.uniform(-45, 45)))
    if kind in ("grating", "mixed"):
        for _ in range(2):
            theta = rng.uniform(0, math.pi)
            period = rng.uniform(6, 30)
            scene["gratings"].append((math.cos(theta) * 2 * math.pi / period,
                                      math.sin(theta) * 2 * math.pi / period,
                                      rng.uniform(0, 2 * math.pi),
                                      rng.uniform(15, 35) if kind == "grating" else rng.uniform(4, 10)))
    return scene


def render(scene, xs, ys):
    """Evaluate the scene at reference coordinates xs, ys (arrays of one shape)."""
    img = np.full(xs.shape, scene["background"])

    # Coordinate ranges of each tile, so that a blob is evaluated only on the tiles it
    # can reach. The test on the pixels themselves is unchanged, and so is every value.
    rows = np.arange(0, xs.shape[0], TILE)
    cols = np.arange(0, xs.shape[1], TILE)
    x_lo = np.minimum.reduceat(np.minimum.reduceat(xs, rows, axis=0), cols, axis=1)
    x_hi = np.maximum.reduceat(np.maximum.reduceat(xs, rows, axis=0), cols, axis=1)
    y_lo = np.minimum.reduceat(np.minimum.reduceat(ys, rows, axis=0), cols, axis=1)
    y_hi = np.maximum.reduceat(np.maximum.reduceat(ys, rows, axis=0), cols, axis=1)

    for bx, by, sigma, amp in scene["blobs"]:
        reach = 5 * sigma
        # One pixel of slack, so that rounding never drops a tile the pixel test would take
        hit = ((x_lo < bx + reach + 1) & (x_hi > bx - reach - 1)
               & (y_lo < by + reach + 1) & (y_hi > by - reach - 1))
        if not hit.any():
            continue
        tile_rows, tile_cols = np.nonzero(hit)
        window = (slice(tile_rows.min() * TILE, (tile_rows.max() + 1) * TILE),
                  slice(tile_cols.min() * TILE, (tile_cols.max() + 1) * TILE))
        wx, wy = xs[window], ys[window]
        near = (np.abs(wx - bx) < reach) & (np.abs(wy - by) < reach)
        if near.any():
            d2 = (wx[near] - bx) ** 2 + (wy[near] - by) ** 2
            img[window][near] += amp * np.exp(-d2 / (2 * sigma * sigma))
    for kx, ky, phase, amp in scene["gratings"]:
        img += amp * np.sin(kx * xs + ky * ys + phase)
    return img


def warp_homography(width, height, angle_deg, scale, shift=(0.0, 0.0)):
    """Rotation by angle (counter-clockwise in the image, y down) and scale about the centre."""
    cx, cy = (width - 1) / 2, (height - 1) / 2
    a = math.radians(angle_deg)
    c, s = math.cos(a) * scale, math.sin(a) * scale
    # y points down, so a counter-clockwise turn on screen is (x, y) -> (c x + s y, -s x + c y)
    rot = np.array([[c, s, 0.0], [-s, c, 0.0], [0.0, 0.0, 1.0]])
    to_origin = np.array([[1.0, 0, -cx], [0, 1.0, -cy], [0, 0, 1.0]])
    back = np.array([[1.0, 0, cx + shift[0]], [0, 1.0, cy + shift[1]], [0, 0, 1.0]])
    return back @ rot @ to_origin


def frame(kind, width, height, seed, homography=None, noise=0.0):
    """Render a frame as uint8; homography maps reference coordinates into this frame."""
    ys, xs = np.mgrid[0:height, 0:width].astype(float)
    if homography is not None:
        inv = np.linalg.inv(homography)
        den = inv[2, 0] * xs + inv[2, 1] * ys + inv[2, 2]
        xr = (inv[0, 0] * xs + inv[0, 1] * ys + inv[0, 2]) / den
        yr = (inv[1, 0] * xs + inv[1, 1] * ys + inv[1, 2]) / den
        xs, ys = xr, yr
    if kind == "flat":
        img = np.full(xs.shape, 100.0)
    else:
        img = render(make_scene(kind, width, height, seed), xs, ys)
    if noise > 0:
        # Warped copies get their own noise, as a second exposure would
        noise_seed = seed * 2 + (homography is not None)
        img += np.random.default_rng(noise_seed).normal(0, noise, img.shape)
    return np.clip(np.rint(img), 0, 255).astype(np.uint8)


def write_frame(path, img, kind, seed, homography=None, reference="none"):
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.with_suffix(".hex").write_text("".join(f"{v:02x}\n" for v in img.ravel()))
    h = np.eye(3) if homography is None else homography
    lines = [f"width {img.shape[1]}", f"height {img.shape[0]}", f"kind {kind}", f"seed {seed}",
             "homography " + " ".join(f"{v:.12g}" for v in h.ravel()), f"reference {reference}"]
    path.with_suffix(".txt").write_text("\n".join(lines) + "\n")


def read_frame(path):
    """Read a frame written by write_frame; returns (image, sidecar dict)."""
    path = Path(path)
    info = {}
    for line in path.with_suffix(".txt").read_text().splitlines():
        key, _, value = line.partition(" ")
        info[key] = value
    width, height = int(info["width"]), int(info["height"])
    info["width"], info["height"] = width, height
    info["homography"] = np.array([float(v) for v in info["homography"].split()]).reshape(3, 3)
    # Two hex digits a pixel, as write_frame writes them
    values = bytes.fromhex("".join(path.with_suffix(".hex").read_text().split()))
    return np.frombuffer(values, dtype=np.uint8).reshape(height, width), info


def write_pair(args, seed, rotate, out):
    """The frame of seed, warped by rotate and args.scale, and its reference with args.pair."""
    homography = None
    if rotate != 0.0 or args.scale != 1.0:
        homography = warp_homography(args.width, args.height, rotate, args.scale)
    reference = "none"
    if args.pair:
        reference = Path(out).name + "_ref"
        write_frame(Path(out).parent / reference,
                    frame(args.kind, args.width, args.height, seed, noise=args.noise),
                    args.kind, seed)
    img = frame(args.kind, args.width, args.height, seed, homography, args.noise)
    write_frame(out, img, args.kind, seed, homography, reference)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--kind", choices=KINDS, default="mixed")
    parser.add_argument("--width", type=int, default=128)
    parser.add_argument("--height", type=int, default=96)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", default="",
                        help="comma-separated seeds, one frame <out>K per seed instead of --seed, "
                             "frame K turned by rotate + K * rotate-step degrees")
    parser.add_argument("--noise", type=float, default=0.0, help="Gaussian noise sigma, grey levels")
    parser.add_argument("--rotate", type=float, default=0.0, help="degrees, counter-clockwise")
    parser.add_argument("--rotate-step", type=float, default=0.0)
    parser.add_argument("--scale", type=float, default=1.0)
    parser.add_argument("--pair", action="store_true",
                        help="also write <out>_ref, the unwarped frame the homography refers to")
    parser.add_argument("--out", required=True, help="output path without suffix")
    args = parser.parse_args()

    if not args.seeds:
        write_pair(args, args.seed, args.rotate, args.out)
        return 0
    for k, seed in enumerate(int(value) for value in args.seeds.split(",")):
        write_pair(args, seed, args.rotate + k * args.rotate_step, f"{args.out}{k}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
