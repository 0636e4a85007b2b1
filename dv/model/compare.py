#!/usr/bin/env python3
"""Accuracy and matching recall of engine records against the floating-point model.

Records come one per line as "<stream> <288 hex digits>", record byte 0 first. The
manifest has one line per frame, "<stream> <frame number> <frame path without suffix>".
Exit status 0 only when every target is met.
"""
import argparse
import math
import os
import sys
from pathlib import Path

# One BLAS thread: the arrays are small, and idle BLAS threads cost processor time that
# the other test jobs need
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
import surf_float  # noqa: E402
from gen_frames import read_frame  # noqa: E402

MATCH_RADIUS = 1.0
POS_TOL = 0.1
DESC_TOL = 2
POS_TARGET = 0.99
DESC_TARGET = 0.99
# Correspondence tolerance for recall, pixels in the warped frame
CORR_TOL = 2.5
PRECISION_LEVELS = (0.5, 0.6, 0.7, 0.8, 0.9)
RECALL_TOL = 0.03
# Lane position step of the engine (SMP_FRAC_W = 12), for a diagnostic only
GRID_STEP = 1 / 4096


class Record:
    def __init__(self, stream, data):
        self.stream = stream
        self.raw = data
        self.x = int.from_bytes(data[0:2], "little") / 16
        self.y = int.from_bytes(data[2:4], "little") / 16
        self.scale = data[4] & 3
        self.lap = bool(data[5] & 1)
        self.upright = bool(data[5] & 2)
        self.angle = int.from_bytes(data[6:8], "little") * 2 * math.pi / surf_float.ANGLE_UNITS
        self.response = int.from_bytes(data[8:12], "little")
        self.frame_num = int.from_bytes(data[12:14], "little")
        self.sigma = int.from_bytes(data[14:16], "little") / 256
        self.desc = np.frombuffer(bytes(data[16:144]), dtype="<i2").astype(int)


def read_records(path):
    records = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            continue
        records.append(Record(int(fields[0]), bytes.fromhex(fields[1])))
    return records


def read_manifest(path):
    frames = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) == 3:
            frames[(int(fields[0]), int(fields[1]))] = fields[2]
    return frames


def nearest(points, scale, x, y):
    """Closest float point of the same scale within MATCH_RADIUS, or None."""
    table = points.get(scale)
    if table is None:
        return None, MATCH_RADIUS
    dist = np.hypot(table[0] - x, table[1] - y)
    best = int(np.argmin(dist))
    if dist[best] > MATCH_RADIUS:
        return None, MATCH_RADIUS
    return table[2][best], float(dist[best])


def by_scale(points):
    table = {}
    for scale in range(4):
        chosen = [p for p in points if p.scale == scale]
        if chosen:
            table[scale] = (np.array([p.x for p in chosen]), np.array([p.y for p in chosen]), chosen)
    return table


def accuracy(records, frames, float_threshold):
    """Match every record to the float model's point of its frame and scale."""
    pos_err, desc_err, unmatched = [], [], 0
    angle_err, own_err, grid_err = [], [], []
    missed = above = 0
    float_points = {}
    for key, path in frames.items():
        recs = [r for r in records if (r.stream, r.frame_num) == key]
        if not recs:
            continue
        img, _ = read_frame(path)
        points = surf_float.detect(img, 0.0)
        table = by_scale(points)
        pairs = []
        integral = surf_float.Integral(img)
        stores = [surf_float.Store(integral, cell) for cell in surf_float.CELL]
        for r in recs:
            p, d = nearest(table, r.scale, r.x, r.y)
            if p is None:
                unmatched += 1
                continue
            pairs.append((r, p))
            pos_err.append(d)
        upright = any(r.upright for r in recs)
        # The descriptor is judged at the record's own position and scale, so that the
        # 12.4 rounding of the position, which the position target covers, stays out of it
        at_record = [surf_float.Point(r.scale, r.x, r.y, r.sigma, r.response, r.lap) for r, _ in pairs]
        surf_float.describe(img, at_record, upright)
        for (r, _), q in zip(pairs, at_record):
            expect = np.rint(q.desc * surf_float.DESC_LSB).astype(int)
            desc_err.extend(np.abs(expect - r.desc))
            turn = (r.angle - q.angle + math.pi) % (2 * math.pi) - math.pi
            angle_err.append(abs(turn))
        # Diagnostics: the same descriptors at the record's own angle, and also at the
        # engine's rounded grid positions
        for scale, store in enumerate(stores):
            chosen = [r for r, _ in pairs if r.scale == scale]
            if not chosen:
                continue
            u = np.array([surf_float.to_grid(r.x, store.cell) for r in chosen])
            v = np.array([surf_float.to_grid(r.y, store.cell) for r in chosen])
            angle = np.array([0.0 if r.upright else r.angle for r in chosen])
            engine = np.array([r.desc for r in chosen])
            own = surf_float.descriptor(store, u, v, angle)
            own_err.extend(np.abs(np.rint(own * surf_float.DESC_LSB).astype(int) - engine).ravel())
            grid = surf_float.descriptor(store, u, v, angle, GRID_STEP)
            grid_err.extend(np.abs(np.rint(grid * surf_float.DESC_LSB).astype(int) - engine).ravel())
        kept = [p for p in points if p.response > float_threshold]
        found = by_scale([Described(r) for r in recs])
        missed += sum(1 for p in kept if nearest(found, p.scale, p.x, p.y)[0] is None)
        above += len(kept)
        float_points[key] = surf_float.describe(img, kept, upright)
    print(f"float points above the threshold {above}, without a record {missed}")
    return (np.array(pos_err), np.array(desc_err), unmatched, float_points, np.array(angle_err),
            np.array(own_err), np.array(grid_err))


def scores(points_a, points_b, homography):
    """Nearest-neighbour matches from frame a into b: (distance, correct), correspondences and
    correspondences by the octave of the nearest point of b."""
    if not points_a or not points_b:
        return [], 0, [0, 0]
    pa = np.array([[p.x, p.y, 1.0] for p in points_a]) @ homography.T
    pa = pa[:, :2] / pa[:, 2:]
    pb = np.array([[p.x, p.y] for p in points_b])
    geo = np.linalg.norm(pa[:, None, :] - pb[None, :, :], axis=2)
    da = np.array([p.desc for p in points_a])
    db = np.array([p.desc for p in points_b])
    dist = np.linalg.norm(da[:, None, :] - db[None, :, :], axis=2)
    best = np.argmin(dist, axis=1)
    result = [(dist[i, best[i]], geo[i, best[i]] <= CORR_TOL) for i in range(len(points_a))]
    has = np.min(geo, axis=1) <= CORR_TOL
    octave = np.array([p.scale // 2 for p in points_b])[np.argmin(geo, axis=1)]
    by_octave = [int(np.sum(has & (octave == o))) for o in (0, 1)]
    return result, int(np.sum(has)), by_octave


def recall_at(matches, correspondences):
    """Best recall at each precision level, or None where the level is never reached."""
    if correspondences == 0 or not matches:
        return [None] * len(PRECISION_LEVELS)
    ordered = sorted(matches, key=lambda m: m[0])
    correct = np.cumsum([m[1] for m in ordered])
    total = np.arange(1, len(ordered) + 1)
    precision = correct / total
    recall = correct / correspondences
    out = []
    for level in PRECISION_LEVELS:
        reach = recall[precision >= level]
        out.append(float(reach.max()) if reach.size else None)
    return out


class Described:
    def __init__(self, r):
        self.x, self.y, self.scale = r.x, r.y, r.scale
        self.desc = r.desc / surf_float.DESC_LSB


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--records", required=True)
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--threshold", type=float, default=0.0,
                        help="float detection threshold; the float model's pairs use this too")
    parser.add_argument("--min-matched", type=int, default=0,
                        help="fail when fewer records match a float point over all frames")
    parser.add_argument("--min-correspondences", type=int, default=0,
                        help="fail when either model has fewer correspondences over all pairs")
    args = parser.parse_args()

    records = read_records(args.records)
    frames = read_manifest(args.manifest)
    pos_err, desc_err, unmatched, float_points, angle_err, own_err, grid_err = accuracy(
        records, frames, args.threshold)
    ok = True
    print(f"records {len(records)}, matched {len(pos_err)}, unmatched {unmatched}")
    if len(pos_err) == 0:
        print("no record matched a float point: accuracy cannot be measured")
        return 1
    if len(pos_err) < args.min_matched:
        print(f"fewer than {args.min_matched} matched points: position and descriptor figures "
              f"cannot be read to {1 - POS_TARGET:.2f}")
        ok = False
    pos_frac = float(np.mean(pos_err <= POS_TOL))
    desc_frac = float(np.mean(desc_err <= DESC_TOL))
    print(f"position within {POS_TOL} px: {pos_frac:.4f} (target {POS_TARGET})")
    print(f"descriptor components within {DESC_TOL} LSB: {desc_frac:.4f} (target {DESC_TARGET}), "
          f"largest error {int(desc_err.max())}")
    ok &= pos_frac >= POS_TARGET and desc_frac >= DESC_TARGET
    print(f"diagnostic: angle within 1 degree {float(np.mean(angle_err <= math.radians(1))):.4f}, "
          f"largest {math.degrees(float(angle_err.max())):.2f} degrees; components within {DESC_TOL} LSB "
          f"at the record's own angle {float(np.mean(own_err <= DESC_TOL)):.4f}, largest {int(own_err.max())}")
    print(f"diagnostic: components within {DESC_TOL} LSB at the record's angle and the engine's grid positions "
          f"{float(np.mean(grid_err <= DESC_TOL)):.4f}, largest {int(grid_err.max())}")

    # Recall on warped pairs, pooled over every pair in the manifest
    # The sidecar names its reference frame without a folder, in the folder of its own frame
    names = {str(Path(path).resolve()): key for key, path in frames.items()}
    engine_matches, float_matches = [], []
    engine_corr = float_corr = 0
    engine_octave, float_octave = [0, 0], [0, 0]
    pairs = 0
    for key, path in frames.items():
        _, info = read_frame(path)
        ref = names.get(str((Path(path).parent / info.get("reference", "none")).resolve()))
        if ref is None:
            continue
        pairs += 1
        h = info["homography"]
        ea = [Described(r) for r in records if (r.stream, r.frame_num) == ref]
        eb = [Described(r) for r in records if (r.stream, r.frame_num) == key]
        m, c, o = scores(ea, eb, h)
        engine_matches += m
        engine_corr += c
        engine_octave = [a + b for a, b in zip(engine_octave, o)]
        m, c, o = scores(float_points.get(ref, []), float_points.get(key, []), h)
        float_matches += m
        float_corr += c
        float_octave = [a + b for a, b in zip(float_octave, o)]
    if pairs:
        engine_recall = recall_at(engine_matches, engine_corr)
        float_recall = recall_at(float_matches, float_corr)
        print(f"pairs {pairs}, correspondences engine {engine_corr}, float {float_corr}")
        print(f"correspondences by octave of the warped point: engine {engine_octave[0]} and "
              f"{engine_octave[1]}, float {float_octave[0]} and {float_octave[1]}")
        if min(engine_corr, float_corr) < args.min_correspondences:
            print(f"fewer than {args.min_correspondences} correspondences: recall cannot be read "
                  f"to {RECALL_TOL}")
            ok = False
        compared = 0
        largest = 0.0
        for level, er, fr in zip(PRECISION_LEVELS, engine_recall, float_recall):
            if fr is None:
                print(f"precision {level}: float model does not reach it")
                continue
            compared += 1
            if er is None:
                print(f"precision {level}: recall engine not reached, float {fr:.4f}")
                ok = False
                continue
            gap = abs(er - fr)
            largest = max(largest, gap)
            print(f"precision {level}: recall engine {er:.4f}, float {fr:.4f}, gap {gap:.4f}")
            ok &= gap <= RECALL_TOL
        if compared == 0:
            print("no precision level reached: recall cannot be compared")
            ok = False
        else:
            print(f"largest recall gap {largest:.4f} (target {RECALL_TOL})")
    elif args.min_correspondences:
        print("no warped pair in the manifest: recall cannot be measured")
        ok = False
    print("targets met" if ok else "targets not met")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
