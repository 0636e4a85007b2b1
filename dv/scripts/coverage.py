#!/usr/bin/env python3
"""Merge the coverage files of the passing tests and report lines, branches and cover points per RTL unit.

make test builds with coverage and leaves one file per test, so this normally only reads
that run. When the last run was not a full run with coverage, the test list is run here
first."""
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from run_tests import instrumented, read_tests  # noqa: E402

BUILD = Path(os.environ.get("BS_BUILD", ROOT / "build" / "tests")).resolve()
COVDIR = BUILD / "coverage"
RUN = BUILD / "run.txt"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TEST_LIST = "dv/tests.txt"


def rel(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def is_rtl(path):
    name = Path(path).name
    return path.startswith("rtl/") and not name.endswith(("_sva.sv", "_bind.sv"))


def unit_of(path):
    return path.split("/")[1]


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def run_is_complete():
    """True when the last test run covered the whole list with coverage on."""
    if not RUN.exists():
        return False
    first = RUN.read_text().splitlines()[0]
    return first == f"list {TEST_LIST} filter '' coverage True"


def run_tests(jobs, timeout):
    cmd = [sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--coverage", "--list", TEST_LIST,
           "--jobs", str(jobs), "--timeout", str(timeout)]
    env = dict(os.environ, BS_BUILD=str(BUILD))
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, env=env,
                            stdin=subprocess.DEVNULL)
    print(result.stdout.strip().splitlines()[-1] if result.stdout.strip() else "test run printed nothing")
    return result.returncode


def read_results():
    status = {}
    if RUN.exists():
        for line in RUN.read_text().splitlines():
            match = re.match(r"^(PASS|FAIL|KNOWN)\s+([A-Za-z0-9_]+)", line)
            if match:
                status[match.group(2)] = match.group(1)
    return status


def read_exclusions(errors):
    regions = []
    if not EXCLUSIONS.exists():
        return regions
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = "" if line.lstrip().startswith("#") else line.strip()
        if not text:
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            errors.append(f"{rel(EXCLUSIONS)}:{number}: needs 'file:first[-last] reason'")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        # A leading `text` must still be on the first line, so a region cannot drift with edits
        anchor = re.match(r"^`([^`]+)`", match.group(4))
        source = ROOT / match.group(1)
        lines = source.read_text().splitlines() if source.exists() else []
        if anchor and (len(lines) < first or anchor.group(1) not in lines[first - 1]):
            errors.append(f"{rel(EXCLUSIONS)}:{number}: `{anchor.group(1)}` is not on "
                          f"{match.group(1)}:{first}, update the exclusion")
            continue
        regions.append({"file": match.group(1), "first": first, "last": last,
                        "reason": match.group(4), "used": False})
    return regions


def excluded(regions, path, line):
    for region in regions:
        if region["file"] == path and region["first"] <= line <= region["last"]:
            region["used"] = True
            return True
    return False


def read_points(dat):
    """Sum the counts of every coverage point over instances, keyed by source position."""
    points = defaultdict(int)
    user = defaultdict(int)
    for line in dat.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        path = rel(fields.get("f", ""))
        if fields.get("page", "").startswith("v_user"):
            user[(path, int(fields.get("l", 0)), fields.get("page", ""), fields.get("o", ""))] += count
            continue
        if fields.get("t") not in ("line", "branch"):
            continue
        key = (path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t"),
               fields.get("o", ""), fields.get("S", ""))
        points[key] += count
    return points, user


def plan_points(user, merged_tests):
    """Test plan cover points, read from the summaries the top-level tests print at the end."""
    scales, octants, outstanding = [0] * 4, [0] * 8, 0
    drops = dict.fromkeys(["dl", "rf", "st", "win", "bus"], 0)
    for name in merged_tests:
        log = BUILD / (name + ".log")
        if not log.exists():
            continue
        for line in log.read_text(errors="replace").splitlines():
            match = re.search(r"scales ([\d ]+), angle octants ([\d ]+)", line)
            if match:
                scales = [a + int(b) for a, b in zip(scales, match.group(1).split())]
                octants = [a + int(b) for a, b in zip(octants, match.group(2).split())]
            match = re.search(r"max (\d+) outstanding", line)
            if match:
                outstanding = max(outstanding, int(match.group(1)))
            match = re.search(r"drop dl (\d+) rf (\d+) rl \d+ st (\d+) win (\d+) bus (\d+)", line)
            if match:
                for key, value in zip(drops, match.groups()):
                    drops[key] += int(value)
    # Cover properties bound by dv/coverage/cover_points.f
    bound = defaultdict(int)
    for (path, _, _, name), count in user.items():
        if path.startswith("dv/coverage/"):
            bound[name] += count

    def from_bound(point, names, summary):
        missing = [name for name in names if name not in bound]
        if missing:
            return (point, False, f"{' '.join(missing)} not in the coverage database")
        hits = [bound[name] for name in names]
        return (point, all(hits), f"{' '.join(map(str, hits))} hits; test summaries: {summary}")

    rows = [
        from_bound("every scale index", [f"cp_scale_{i}" for i in range(4)],
                   "records per scale " + " ".join(map(str, scales))),
        from_bound("every angle octant", [f"cp_octant_{i}" for i in range(8)],
                   "records per octant " + " ".join(map(str, octants))),
        from_bound("eight bursts outstanding", ["cp_outstanding_8"], f"largest count {outstanding}"),
    ]
    for key, reason, name in [("dl", "DEADLINE", "cp_drop_deadline"),
                              ("rf", "RING_FULL", "cp_drop_ring_full"),
                              ("win", "WINDOW", "cp_drop_window"),
                              ("bus", "BUS_ERROR", "cp_drop_bus_error"),
                              ("st", "STALE", "cp_drop_stale")]:
        rows.append(from_bound(f"drop reason {reason}", [name], f"{drops[key]} drops counted"))
    for point, name in [("record split at a 4 KB boundary", "cp_split_4k"),
                        ("ring wrap", "cp_ring_wrap"), ("ring full", "cp_ring_full"),
                        ("consumer write of a stale epoch", "cp_stale_epoch"),
                        ("ring moved by a re-arm", "cp_ring_moved"),
                        ("ring kept by a re-arm", "cp_ring_kept"),
                        ("match walk capped at VISIT_MAX", "cp_match_capped"),
                        ("match candidate at the best distance", "cp_match_tie"),
                        ("match record over MATCH_PTS not stored", "cp_match_over_pts"),
                        ("match keypoints waiting for a held region", "cp_match_wait_held"),
                        ("match keypoints waiting for a region clear", "cp_match_wait_clear"),
                        ("match keypoints waiting for the done marker of two frames before",
                         "cp_match_wait_marker"),
                        ("match frame taking its region after the next frame", "cp_match_take_late"),
                        ("match pending queue full, records held in the writer", "cp_match_pend_full"),
                        ("match entry dropped by a full match ring", "cp_match_ring_full"),
                        ("match entry dropped by the window", "cp_match_window"),
                        ("error response to a match entry", "cp_match_bus_error"),
                        ("MATCH_DONE of a frame without records", "cp_match_done_empty"),
                        ("HALT holding a ready query", "cp_match_halt_query"),
                        ("IDLE under HALT with queries waiting", "cp_match_halt_idle"),
                        ("reset with queries waiting", "cp_match_reset_waiting")]:
        if name in bound:
            rows.append((point, bound[name] > 0, f"{name} {bound[name]} times"))
        else:
            rows.append((point, False, f"{name} not in the coverage database"))
    return rows


def regions_of(lines):
    """Group sorted line numbers into runs, allowing a gap of up to two lines."""
    runs = []
    for line in sorted(lines):
        if runs and line - runs[-1][1] <= 3:
            runs[-1][1] = line
            runs[-1][2] += 1
        else:
            runs.append([line, line, 1])
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--run", action="store_true",
                        help="run the whole test list with coverage even when a complete run is there")
    parser.add_argument("--no-run", action="store_true",
                        help="fail rather than run the tests when no complete run is there")
    parser.add_argument("--include-failing", action="store_true",
                        help="also merge the coverage of tests that failed")
    parser.add_argument("--threshold", type=float, default=90.0,
                        help="least percentage of lines and of branches of every unit")
    parser.add_argument("--regions", type=int, default=5,
                        help="largest uncovered regions printed per unit")
    parser.add_argument("--files", nargs="+", default=[], metavar="UNIT",
                        help="also print the figures of every file of these units")
    args = parser.parse_args()

    errors = []
    if args.no_run and not run_is_complete():
        print(f"ERROR no complete test run with coverage in {rel(BUILD)}")
        print("coverage: FAILED, no figures")
        print("0 passed, 1 failed")
        return 1
    if args.run or not run_is_complete():
        print("no complete test run with coverage in " + rel(BUILD) + ", running the test list")
        run_tests(args.jobs, args.timeout)
    else:
        print("reporting on the test run of " + rel(RUN))
    status = read_results()
    if not status:
        errors.append("no test results found")

    # Coverage files to merge. Tests of the builds compiled without coverage write none.
    plain = {t["name"] for t in read_tests(ROOT / TEST_LIST) if not instrumented(t["flist"], True)}
    dats = []
    for name, result in sorted(status.items()):
        dat = COVDIR / (name + ".dat")
        wanted = result == "PASS" or args.include_failing
        if name in plain:
            continue
        if wanted and dat.exists():
            dats.append(dat)
        elif result == "PASS":
            errors.append(f"{name} passed but wrote no coverage file")
    failing = sorted(name for name, result in status.items() if result != "PASS")

    merged = COVDIR / "merged.dat"
    if merged.exists():
        merged.unlink()
    if dats:
        result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in dats],
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            errors.append("verilator_coverage merge failed: " + result.stderr.strip()[:200])
        else:
            subprocess.run(["verilator_coverage", "--annotate", str(COVDIR / "annotate"),
                            "--annotate-min", "1", str(merged)], cwd=ROOT, capture_output=True)
    if not merged.exists():
        errors.append("no merged coverage database")
        for error in errors:
            print("ERROR " + error)
        print("coverage: FAILED, no figures")
        print("0 passed, 1 failed")
        return 1

    points, user = read_points(merged)
    exclusions = read_exclusions(errors)

    # Line and branch figures per file
    line_hits = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed_branches = defaultdict(list)
    sources = {}
    unmeasured = defaultdict(list)
    for (path, line, _, point_type, kind, span), count in points.items():
        if not is_rtl(path):
            continue
        is_branch = point_type == "branch" or kind != "block"

        # Verilator 5.052 never counts a branch that leaves its function by return, so such
        # branches are listed apart instead of being reported as missed
        if path not in sources:
            source = ROOT / path
            sources[path] = source.read_text().splitlines() if source.exists() else []
        text = sources[path]
        if is_branch and count == 0 and span and any(
                0 < number <= len(text) and re.search(r"\breturn\b", text[number - 1])
                for number in line_set(span)):
            unmeasured[unit_of(path)].append((path, line))
            continue
        # A line is hit when any block or branch holding a statement on it ran. An implicit
        # else has no span and marks no source line.
        for number in (line_set(span) if span else ({line} if point_type == "line" else set())):
            if excluded(exclusions, path, number):
                continue
            line_hits[path][number] = line_hits[path].get(number, False) or count > 0
        if not is_branch or excluded(exclusions, path, line):
            continue
        branches[path][1] += 1
        if count > 0:
            branches[path][0] += 1
        else:
            missed_branches[path].append((line, kind))

    units = defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0], "missed": {}})
    for path in set(line_hits) | set(branches):
        unit = units[unit_of(path)]
        hits = line_hits.get(path, {})
        unit["lines"][0] += sum(1 for hit in hits.values() if hit)
        unit["lines"][1] += len(hits)
        unit["branches"][0] += branches[path][0]
        unit["branches"][1] += branches[path][1]
        missed = [number for number, hit in hits.items() if not hit]
        if missed:
            unit["missed"][path] = missed

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    print(f"Coverage of {len(dats)} tests" + (" (failing tests included)" if args.include_failing else "")
          + (f", not merged: {' '.join(failing)}" if failing and not args.include_failing else ""))
    skipped = sorted(name for name in status if name in plain)
    if skipped:
        print(f"not instrumented ({len(skipped)} tests of builds without coverage): {' '.join(skipped)}")
    print(f"{'unit':8} {'lines':>16} {'branches':>16}")
    total_lines, total_branches = [0, 0], [0, 0]
    for name in sorted(units):
        unit = units[name]
        print(f"{name:8} {unit['lines'][0]:6}/{unit['lines'][1]:<6} {percent(unit['lines']):5.1f}%"
              f" {unit['branches'][0]:6}/{unit['branches'][1]:<6} {percent(unit['branches']):5.1f}%")
        for index in range(2):
            total_lines[index] += unit["lines"][index]
            total_branches[index] += unit["branches"][index]
    print(f"{'total':8} {total_lines[0]:6}/{total_lines[1]:<6} {percent(total_lines):5.1f}%"
          f" {total_branches[0]:6}/{total_branches[1]:<6} {percent(total_branches):5.1f}%")
    for path in sorted(set(line_hits) | set(branches)):
        if unit_of(path) not in args.files:
            continue
        hits = line_hits.get(path, {})
        lines = [sum(1 for hit in hits.values() if hit), len(hits)]
        print(f"  {path:44} {lines[0]:5}/{lines[1]:<5} {percent(lines):5.1f}%"
              f" {branches[path][0]:5}/{branches[path][1]:<5} {percent(branches[path]):5.1f}%")

    # Uncovered regions, largest first
    report = []
    for name in sorted(units):
        runs = []
        for path, missed in units[name]["missed"].items():
            runs += [(count, path, first, last) for first, last, count in regions_of(missed)]
        runs.sort(key=lambda run: (-run[0], run[1], run[2]))
        for count, path, first, last in runs[:args.regions]:
            print(f"  uncovered {name:6} {path}:{first}-{last} ({count} lines)")
        report += [f"{path}:{first}-{last} {count}" for count, path, first, last in runs]
    (COVDIR / "uncovered_lines.txt").write_text("\n".join(report) + "\n")
    (COVDIR / "uncovered_branches.txt").write_text(
        "".join(f"{path}:{line} {kind}\n" for path in sorted(missed_branches)
                for line, kind in sorted(missed_branches[path])))

    if unmeasured:
        print(f"not measured (branches ending in return): "
              + ", ".join(f"{name} {len(unmeasured[name])}" for name in sorted(unmeasured)))
    (COVDIR / "unmeasured.txt").write_text(
        "".join(f"{path}:{line}\n" for name in sorted(unmeasured)
                for path, line in sorted(set(unmeasured[name]))))

    # Cover properties and covergroup bins, reported but not gated
    zero = sorted(key for key, count in user.items() if count == 0)
    if user:
        print(f"user cover points: {len(user) - len(zero)}/{len(user)} reached")
    (COVDIR / "unreached_user.txt").write_text(
        "".join(f"{path}:{line} {page} {name}\n" for path, line, page, name in zero))

    print("test plan cover points:")
    missed = 0
    plan = plan_points(user, [dat.stem for dat in dats])
    for point, reached, detail in plan:
        mark = "reached" if reached else "MISSED"
        missed += 0 if reached else 1
        print(f"  {mark:8} {point}: {detail}")

    for region in exclusions:
        if not region["used"]:
            print(f"WARNING exclusion matches no coverage point: {region['file']}:{region['first']}")
    for error in errors:
        print("ERROR " + error)
    # The threshold holds for every unit, lines and branches each
    below = []
    checks = []
    for name in sorted(units):
        for kind in ("lines", "branches"):
            value = percent(units[name][kind])
            checks.append(value >= args.threshold)
            if value < args.threshold:
                below.append(f"{name} {kind} {value:.1f}%")
    if not units:
        below.append("no unit measured")
        checks.append(False)
    if below:
        print("units below the threshold: " + ", ".join(below))
    checks += [reached for _, reached, _ in plan] + [False] * len(errors)
    verdict = "PASSED" if all(checks) else "FAILED"
    print(f"coverage: {verdict}, lines {percent(total_lines):.1f}%, branches "
          f"{percent(total_branches):.1f}%, threshold {args.threshold:.0f}% per unit, "
          f"{len(below)} unit figures below it, "
          f"{missed} test plan cover points missed, {len(dats)} tests merged, {len(failing)} not passing")
    print(f"{sum(checks)} passed, {len(checks) - sum(checks)} failed")
    return 1 if verdict == "FAILED" else 0


if __name__ == "__main__":
    sys.exit(main())
