#!/usr/bin/env python3
"""Frame sequences in which every frame is a small homography of the one before."""
import argparse
import math
import os
import sys
from pathlib import Path

# One BLAS thread, as in match_float.py
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
from gen_frames import KINDS, make_scene, render, warp_homography, write_frame  # noqa: E402

# Blob reach used by render(), in blob sigmas
BLOB_REACH = 5


def draw_motion(rng, width, height, rotate, scale, shift):
    """One step: rotation in degrees, scale factor and shift in pixels, about the centre."""
    angle = float(rng.uniform(-rotate, rotate))
    factor = math.exp(float(rng.uniform(-1, 1)) * math.log1p(scale))
    offset = (float(rng.uniform(-shift, shift)), float(rng.uniform(-shift, shift)))
    return warp_homography(width, height, angle, factor, offset), (angle, factor, offset)


def visible_scene(scene, xs, ys):
    """The scene without the blobs that cannot reach any of the given reference points."""
    blobs = [b for b in scene["blobs"]
             if xs.min() - BLOB_REACH * b[2] < b[0] < xs.max() + BLOB_REACH * b[2]
             and ys.min() - BLOB_REACH * b[2] < b[1] < ys.max() + BLOB_REACH * b[2]]
    return dict(scene, blobs=blobs)


def render_frame(scene, width, height, to_frame, noise, noise_seed):
    """Render the scene through to_frame, which maps scene coordinates into this frame."""
    ys, xs = np.mgrid[0:height, 0:width].astype(float)
    inv = np.linalg.inv(to_frame)
    den = inv[2, 0] * xs + inv[2, 1] * ys + inv[2, 2]
    xr = (inv[0, 0] * xs + inv[0, 1] * ys + inv[0, 2]) / den
    yr = (inv[1, 0] * xs + inv[1, 1] * ys + inv[1, 2]) / den
    img = render(visible_scene(scene, xr, yr), xr, yr)
    if noise > 0:
        img += np.random.default_rng(noise_seed).normal(0, noise, img.shape)
    return np.clip(np.rint(img), 0, 255).astype(np.uint8)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--kind", choices=KINDS, default="texture")
    parser.add_argument("--width", type=int, default=320)
    parser.add_argument("--height", type=int, default=240)
    parser.add_argument("--frames", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rotate", type=float, default=3.0, help="largest turn per frame, degrees")
    parser.add_argument("--scale", type=float, default=0.03, help="largest scale change per frame, relative")
    parser.add_argument("--shift", type=float, default=4.0, help="largest shift per frame and axis, pixels")
    parser.add_argument("--noise", type=float, default=0.0, help="Gaussian noise sigma, grey levels")
    parser.add_argument("--stream", type=int, default=0, help="stream number written to the manifest")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()

    # The scene extends half a frame past every edge, so that content moved into view is
    # as dense as the rest. Its blob count grows with its area, like make_scene's own.
    pad = max(args.width, args.height) // 2
    scene = make_scene(args.kind, args.width + 2 * pad, args.height + 2 * pad, args.seed)
    scene["blobs"] = [(x - pad, y - pad, sigma, amp) for x, y, sigma, amp in scene["blobs"]]

    rng = np.random.default_rng([args.seed, 1])
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    to_frame = np.eye(3)
    manifest = []
    for k in range(args.frames):
        step, reference = None, "none"
        if k > 0:
            step, (angle, factor, offset) = draw_motion(rng, args.width, args.height, args.rotate,
                                                        args.scale, args.shift)
            to_frame = step @ to_frame
            reference = f"frame{k - 1}"
            print(f"frame {k}: turn {angle:+.3f} degrees, scale {factor:.4f}, "
                  f"shift ({offset[0]:+.2f}, {offset[1]:+.2f}) px")
        img = render_frame(scene, args.width, args.height, to_frame, args.noise, [args.seed, 2, k])
        write_frame(out / f"frame{k}", img, args.kind, args.seed, step, reference)
        manifest.append(f"{args.stream} {k} {out / f'frame{k}'}")
    (out / "manifest.txt").write_text("\n".join(manifest) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
