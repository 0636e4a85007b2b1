#!/usr/bin/env python3
"""Previous-frame match accuracy: int8 against int16 distances, and against a float matcher.

Records come one per line as "<stream> <288 hex digits>" or "<stream> <ring index> <288 hex
digits>", in ring order per stream; without an index a record's ring index is its place in
its stream counted from 0. Entries, when given, come as "<stream> <32 hex digits>", entry
byte 0 first. The manifest has one line per frame, "<stream> <frame number> <frame path
without suffix>", and each frame's sidecar holds the homography from the frame before.
Exit status 0 only when both targets are met.
"""
import argparse
import os
import sys
from pathlib import Path

# One BLAS thread: the arrays are small, and other test jobs need the cores
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
import surf_float  # noqa: E402
from compare import Record, read_manifest  # noqa: E402
from gen_frames import read_frame  # noqa: E402

DESC_SHIFT = 7
SHIFTS = (6, 7, 8)
AGREE_TARGET = 0.99
RATE_TOL = 0.02
# A match is correct when the homography takes its keypoint this close to the query, pixels
CORRECT_TOL = 2.0
NONE_DIST = 0xFFFFFFFF
CAND_MAX = 255
FRAME_MOD = 65536

FLAG_FOUND = 1
FLAG_RATIO = 2
FLAG_NO_PREV = 4
FLAG_PREV_CUT = 8
FLAG_CAPPED = 16


class Settings:
    def __init__(self, args):
        self.radius = args.radius
        self.bucket = 1 << args.bucket_shift
        self.bucket_shift = args.bucket_shift
        self.visit_max = args.visit_max
        self.sign = args.sign
        self.ratio = args.ratio
        self.match_pts = args.match_pts


class Keypoint:
    def __init__(self, stream, index, data):
        rec = Record(stream, data)
        self.rec = rec
        self.stream, self.index = stream, index & 0xFFFF
        self.frame = rec.frame_num
        self.x16 = int.from_bytes(data[0:2], "little")
        self.y16 = int.from_bytes(data[2:4], "little")
        self.lap = int(rec.lap)
        self.desc = rec.desc.astype(np.int64)
        self.float_desc = None


class Entry:
    def __init__(self, index, frame, best=0, flags=0, candidates=0, best_dist=NONE_DIST,
                 second_dist=NONE_DIST):
        self.index, self.frame, self.best, self.flags = index, frame, best, flags
        self.candidates, self.best_dist, self.second_dist = candidates, best_dist, second_dist

    @classmethod
    def unpack(cls, data):
        word = lambda lo, hi: int.from_bytes(data[lo:hi], "little")  # noqa: E731
        return cls(word(0, 2), word(2, 4), word(4, 6), data[6], data[7], word(8, 12), word(12, 16))

    def pack(self):
        return (self.index.to_bytes(2, "little") + self.frame.to_bytes(2, "little")
                + self.best.to_bytes(2, "little") + bytes([self.flags, self.candidates])
                + self.best_dist.to_bytes(4, "little") + self.second_dist.to_bytes(4, "little"))

    def fields(self):
        return (self.index, self.frame, self.best, self.flags, self.candidates, self.best_dist,
                self.second_dist)


def read_records(path):
    keypoints, count = [], {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) not in (2, 3):
            continue
        stream = int(fields[0])
        index = int(fields[1]) if len(fields) == 3 else count.get(stream, 0)
        count[stream] = count.get(stream, 0) + 1
        keypoints.append(Keypoint(stream, index, bytes.fromhex(fields[-1])))
    return keypoints


def read_entries(path):
    entries = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            continue
        entry = Entry.unpack(bytes.fromhex(fields[1]))
        entries[(int(fields[0]), entry.index)] = entry
    return entries


def reduce(desc, shift):
    """int16 components to int8: arithmetic shift with rounding half up, saturated."""
    return np.clip((desc + (1 << (shift - 1))) >> shift, -128, 127)


def best_two(dists):
    """Places of the best and second-best distance in visit order; ties keep the earlier."""
    best = second = None
    for i, d in enumerate(dists):
        if best is None or d < dists[best]:
            best, second = i, best
        elif second is None or d < dists[second]:
            second = i
    return best, second


def passes(dists, best, second, ratio):
    return best is not None and (second is None or 256 * dists[best] < ratio * dists[second])


class Frame:
    def __init__(self):
        self.records = []
        self.stored = []
        self.buckets = {}


def build_frames(keypoints, settings):
    """Frames per (stream, frame number) with their stored keypoints and bucket lists."""
    frames = {}
    for kp in keypoints:
        frame = frames.setdefault((kp.stream, kp.frame), Frame())
        frame.records.append(kp)
        if len(frame.stored) < settings.match_pts:
            frame.stored.append(kp)
            key = (kp.x16 >> (4 + settings.bucket_shift), kp.y16 >> (4 + settings.bucket_shift))
            frame.buckets.setdefault(key, []).insert(0, kp)
    return frames


def in_reach(kp, query, settings):
    dx, dy = kp.x16 - query.x16, kp.y16 - query.y16
    if dx * dx + dy * dy > (16 * settings.radius) ** 2:
        return False
    return not settings.sign or kp.lap == query.lap


def walk(prev, query, settings):
    """Candidates in visit order, and whether the walk was capped."""
    size = 16 * settings.bucket
    reach = 16 * settings.radius
    bx, by = query.x16 >> (4 + settings.bucket_shift), query.y16 >> (4 + settings.bucket_shift)
    visited, held = [], 0
    for row in (by - 1, by, by + 1):
        if row < 0 or not (size * row <= query.y16 + reach and size * (row + 1) > query.y16 - reach):
            continue
        for col in (bx - 1, bx, bx + 1):
            if col < 0 or not (size * col <= query.x16 + reach and size * (col + 1) > query.x16 - reach):
                continue
            bucket = prev.buckets.get((col, row), [])
            held += len(bucket)
            visited += bucket[:max(0, settings.visit_max - len(visited))]
    return [kp for kp in visited if in_reach(kp, query, settings)], held > settings.visit_max


class Query:
    def __init__(self, kp, prev, entry):
        self.kp, self.prev, self.entry = kp, prev, entry
        self.candidates = []
        self.best16 = None
        self.pass16 = False
        self.best8 = {}
        self.pass8 = {}


def run_queries(frames, settings):
    """Entries by the matching rules, and the int16 and int8 best matches of every query."""
    queries = []
    for (stream, number), frame in sorted(frames.items()):
        prev = frames.get((stream, (number - 1) % FRAME_MOD))
        for kp in frame.stored:
            entry = Entry(kp.index, kp.frame)
            query = Query(kp, prev, entry)
            queries.append(query)
            if prev is None:
                entry.flags = FLAG_NO_PREV
                continue
            if len(prev.records) > len(prev.stored):
                entry.flags |= FLAG_PREV_CUT
            cands, capped = walk(prev, kp, settings)
            query.candidates = cands
            if capped:
                entry.flags |= FLAG_CAPPED
            entry.candidates = min(len(cands), CAND_MAX)
            if not cands:
                continue
            table = np.array([c.desc for c in cands])
            d16 = [int(v) for v in ((table - kp.desc) ** 2).sum(axis=1)]
            best, second = best_two(d16)
            query.best16 = cands[best]
            query.pass16 = passes(d16, best, second, settings.ratio)
            for shift in SHIFTS:
                d8 = [int(v) for v in ((reduce(table, shift) - reduce(kp.desc, shift)) ** 2).sum(axis=1)]
                best, second = best_two(d8)
                query.best8[shift] = cands[best]
                query.pass8[shift] = passes(d8, best, second, settings.ratio)
                if shift == DESC_SHIFT:
                    entry.best = cands[best].index
                    entry.flags |= FLAG_FOUND
                    if passes(d8, best, second, settings.ratio):
                        entry.flags |= FLAG_RATIO
                    entry.best_dist = d8[best]
                    entry.second_dist = NONE_DIST if second is None else d8[second]
    return queries


def check_entries(queries, given):
    """Every given entry against the one the rules give; returns the number that differ."""
    names = ("record index", "frame number", "best index", "flags", "candidates", "best distance",
             "second distance")
    differ = 0
    for query in queries:
        key = (query.kp.stream, query.kp.index)
        entry = given.get(key)
        if entry is None:
            differ += 1
            if differ <= 10:
                print(f"no entry for stream {key[0]} record {key[1]}")
            continue
        if entry.fields() != query.entry.fields():
            differ += 1
            if differ <= 10:
                diffs = [f"{n} {a} (rules {b})" for n, a, b in zip(names, entry.fields(), query.entry.fields())
                         if a != b]
                print(f"entry of stream {key[0]} record {key[1]}: " + ", ".join(diffs))
    extra = len(given) - sum(1 for q in queries if (q.kp.stream, q.kp.index) in given)
    if extra:
        print(f"{extra} entries for records that the rules give no entry")
    return differ + extra


def homographies(frames, manifest):
    """Homography from frame n - 1 into frame n per (stream, n), where the sidecar of frame n
    names frame n - 1 as its reference."""
    paths = {key: str(Path(path).resolve()) for key, path in manifest.items()}
    out = {}
    for (stream, number), path in manifest.items():
        _, info = read_frame(path)
        prev = paths.get((stream, (number - 1) % FRAME_MOD))
        ref = info.get("reference", "none")
        if prev is not None and ref != "none" and str((Path(path).parent / ref).resolve()) == prev:
            out[(stream, number)] = info["homography"]
    return out


def mapped(kp, h):
    p = h @ np.array([kp.rec.x, kp.rec.y, 1.0])
    return p[:2] / p[2]


def correct(kp, query, h):
    return float(np.hypot(*(mapped(kp, h) - np.array([query.rec.x, query.rec.y])))) <= CORRECT_TOL


def float_descriptors(frames, manifest):
    """The float model's descriptor at every record's position and scale, with its own angle."""
    for key, frame in frames.items():
        img, _ = read_frame(manifest[key])
        points = [surf_float.Point(kp.rec.scale, kp.rec.x, kp.rec.y, kp.rec.sigma, kp.rec.response,
                                   kp.rec.lap) for kp in frame.records]
        surf_float.describe(img, points, any(kp.rec.upright for kp in frame.records))
        for kp, p in zip(frame.records, points):
            kp.float_desc = p.desc


def float_match(query, settings):
    """Best float match among every record of the previous frame in reach, if it passes."""
    cands = [kp for kp in query.prev.records if in_reach(kp, query.kp, settings)]
    if not cands:
        return None
    table = np.array([c.float_desc for c in cands])
    dists = list(((table - query.kp.float_desc) ** 2).sum(axis=1))
    best, second = best_two(dists)
    return cands[best] if passes(dists, best, second, settings.ratio) else None


def rate(part, whole):
    return part / whole if whole else float("nan")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--records", required=True)
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--entries", help="entries of the block or the model; without it the rules' own")
    parser.add_argument("--write-entries", help="write the entries that the rules give, in the entry format")
    parser.add_argument("--radius", type=int, default=16, help="RADIUS, pixels")
    parser.add_argument("--bucket-shift", type=int, default=5, help="BUCKET_SHIFT k, buckets of 2^k pixels")
    parser.add_argument("--visit-max", type=int, default=128)
    parser.add_argument("--sign", type=int, default=1)
    parser.add_argument("--ratio", type=int, default=164, help="RATIO, squared distance ratio times 256")
    parser.add_argument("--match-pts", type=int, default=2560, help="MATCH_PTS of the build")
    parser.add_argument("--targets", choices=("all", "agreement"), default="all",
                        help="agreement: the precision and recall figures are printed but not judged")
    parser.add_argument("--min-queries", type=int, default=300,
                        help="fail when a figure rests on fewer queries or matches")
    args = parser.parse_args()
    settings = Settings(args)
    if settings.radius > settings.bucket:
        print(f"FAIL: radius {settings.radius} px is larger than the {settings.bucket} px buckets")
        return 1

    keypoints = read_records(args.records)
    manifest = read_manifest(args.manifest)
    frames = build_frames(keypoints, settings)
    missing = sorted(key for key in frames if key not in manifest)
    if missing:
        print(f"frames with records but not in the manifest: {missing}")
        print("FAIL: the float descriptors cannot be computed")
        return 1
    queries = run_queries(frames, settings)
    matched = [q for q in queries if q.prev is not None]
    print(f"records {len(keypoints)} in {len(frames)} frames, queries {len(queries)}, "
          f"with a previous frame {len(matched)}")
    print(f"settings: radius {settings.radius} px, buckets {settings.bucket} px, visit max "
          f"{settings.visit_max}, sign {settings.sign}, ratio {settings.ratio}/256")
    capped = sum(1 for q in matched if q.entry.flags & FLAG_CAPPED)
    counts = np.array([len(q.candidates) for q in matched]) if matched else np.zeros(1)
    print(f"walks capped {capped}, queries without a candidate {int(np.sum(counts == 0))}, "
          f"candidates per query: median {float(np.median(counts)):.0f}, largest {int(counts.max())}")

    # An uncapped walk must find every stored keypoint in reach
    missed = sum(1 for q in matched if not q.entry.flags & FLAG_CAPPED
                 and len(q.candidates) != sum(1 for kp in q.prev.stored if in_reach(kp, q.kp, settings)))
    if missed:
        print(f"FAIL: {missed} uncapped walks miss a stored keypoint in reach")
        return 1

    if args.write_entries:
        Path(args.write_entries).write_text(
            "".join(f"{q.kp.stream} {q.entry.pack().hex()}\n" for q in queries))
    ok = True
    if args.entries:
        given = read_entries(args.entries)
        differ = check_entries(queries, given)
        print(f"entries given {len(given)}, differing from the rules {differ}")
        if differ:
            print("FAIL: the given entries do not follow the matching rules")
            ok = False
        best_of = {key: entry.best for key, entry in given.items()}
        source = "given entries"
    else:
        best_of = {(q.kp.stream, q.kp.index): q.entry.best for q in queries}
        source = "entries by the rules"

    # (a) int8 best against int16 best, over the queries whose int16 best passes the ratio
    judged = [q for q in matched if q.pass16]
    several = [q for q in judged if len(q.candidates) > 1]
    agree = sum(1 for q in judged if best_of.get((q.kp.stream, q.kp.index)) == q.best16.index)
    print(f"int16 ratio-passing queries {len(judged)}, {len(several)} of them with two or more candidates")
    for shift in SHIFTS:
        same = sum(1 for q in judged if q.best8[shift] is q.best16)
        same_several = sum(1 for q in several if q.best8[shift] is q.best16)
        print(f"shift {shift}: int8 best equals int16 best in {same} of {len(judged)}, "
              f"{rate(same, len(judged)):.4f}; with two or more candidates {rate(same_several, len(several)):.4f}")
    # Diagnostics that tell the shifts apart: every query with two or more candidates, and
    # the ratio decision itself
    several_all = [q for q in matched if len(q.candidates) > 1]
    for shift in SHIFTS:
        same = sum(1 for q in several_all if q.best8[shift] is q.best16)
        decided = sum(1 for q in several_all if q.pass8[shift] == q.pass16)
        print(f"diagnostic, shift {shift}: over all {len(several_all)} queries with two or more candidates, "
              f"int8 best equals int16 best {rate(same, len(several_all)):.4f}, ratio decision equal "
              f"{rate(decided, len(several_all)):.4f}")
    agree_rate = rate(agree, len(judged))
    if len(judged) < args.min_queries:
        print(f"(a) FAIL: {len(judged)} int16 ratio-passing queries, under {args.min_queries}, "
              "too few to decide")
        ok = False
    else:
        verdict = agree_rate >= AGREE_TARGET
        print(f"(a) {'PASS' if verdict else 'FAIL'}: int8 best ({source}) equals int16 best in {agree} "
              f"of {len(judged)}, {agree_rate:.4f} (target {AGREE_TARGET})")
        ok &= verdict

    # (b) precision and recall against the homography, entries and float matcher
    homs = homographies(frames, manifest)
    scored = [q for q in matched if (q.kp.stream, q.kp.frame) in homs]
    if len(scored) < len(matched):
        print(f"queries whose frame has no homography from the frame before: {len(matched) - len(scored)}, "
              "left out of (b)")
    float_descriptors(frames, manifest)
    by_index = {(kp.stream, kp.index): kp for kp in keypoints}
    corr = entry_pass = entry_ok = float_pass = float_ok = 0
    for q in scored:
        h = homs[(q.kp.stream, q.kp.frame)]
        if any(correct(kp, q.kp, h) for kp in q.prev.records if in_reach(kp, q.kp, settings)):
            corr += 1
        entry = q.entry if not args.entries else given.get((q.kp.stream, q.kp.index))
        if entry is not None and entry.flags & FLAG_RATIO:
            entry_pass += 1
            best = by_index.get((q.kp.stream, entry.best))
            entry_ok += best is not None and correct(best, q.kp, h)
        best = float_match(q, settings)
        if best is not None:
            float_pass += 1
            float_ok += correct(best, q.kp, h)
    figures = {
        "entries": (rate(entry_ok, entry_pass), rate(entry_ok, corr)),
        "float": (rate(float_ok, float_pass), rate(float_ok, corr)),
    }
    print(f"correspondences within {CORRECT_TOL} px {corr} of {len(scored)} queries")
    print(f"entries: ratio-passing matches {entry_pass}, correct {entry_ok}, precision "
          f"{figures['entries'][0]:.4f}, recall {figures['entries'][1]:.4f}")
    print(f"float: ratio-passing matches {float_pass}, correct {float_ok}, precision "
          f"{figures['float'][0]:.4f}, recall {figures['float'][1]:.4f}")
    if args.targets == "agreement":
        gaps = [abs(a - b) for a, b in zip(figures["entries"], figures["float"])]
        print(f"(b) not judged here: precision gap {gaps[0]:.4f}, recall gap {gaps[1]:.4f}")
    elif min(corr, entry_pass, float_pass) < args.min_queries:
        print(f"(b) FAIL: fewer than {args.min_queries} correspondences or ratio-passing matches, "
              "too few to decide")
        ok = False
    else:
        gaps = [abs(a - b) for a, b in zip(figures["entries"], figures["float"])]
        verdict = max(gaps) <= RATE_TOL
        print(f"(b) {'PASS' if verdict else 'FAIL'}: precision gap {gaps[0]:.4f}, recall gap {gaps[1]:.4f} "
              f"(target {RATE_TOL})")
        ok &= verdict
    print("targets met" if ok else "targets not met")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
