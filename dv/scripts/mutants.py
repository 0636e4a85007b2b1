#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.tsv, and run each against its catching test.

draw: shuffles the candidate lines of the units' RTL with shuf from a fixed seed, keeps the
table's rows half in control logic, and gives each line the first operator of the fixed
list that applies. Rows are only ever added. run: finds each row's old text in its file
(the occurrence nearest the recorded line), applies the fault to a copy of the tree and
runs the row's test there. The fault is killed when that test fails on a check, an
assertion or the testbench's cycle watchdog; a build error or a wall-clock time-out is no
kill."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
UNITS_FILE = ROOT / "dv" / "mutants" / "units.txt"
BUILD = Path(os.environ.get("BS_BUILD", ROOT / "build" / "mutants")).resolve()
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
TABLE_SIZE = 30
MAX_WAIVED = 2
UNIT_TESTS = {
    "iig": "dv/unit/fe/tests.txt", "det": "dv/unit/fe/tests.txt", "nms": "dv/unit/fe/tests.txt",
    "msr": "dv/unit/msr/tests.txt", "adm": "dv/unit/sched/tests.txt", "sched": "dv/unit/sched/tests.txt",
    "sri": "dv/unit/ori/tests.txt", "ori": "dv/unit/ori/tests.txt", "desc": "dv/unit/desc/tests.txt",
    "norm": "dv/unit/desc/tests.txt", "engine": "dv/unit/desc/tests.txt", "wr": "dv/unit/wr/tests.txt",
    "regs": "dv/unit/regs/tests.txt",
}

# Fixed operator list, tried in order on the drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", ">="), (r">=", "<"), (r"<=(?=\s*[^=])", None),
    (r"\+ *1'b1", "- 1'b1"), (r"(?<![+\-*/])\+(?![+:])", "-"), (r"(?<![-+])-(?![->:])", "+"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"!(?!=)", ""), (r"~", ""),
    (r"\|(?!\|)", "&"), (r"&(?!&)", "|"),
]
CONTROL = re.compile(r"\b(if|case|state|valid|ready|pop|push|full|empty|done|busy|en|last|first|claim|credit)\b")
GENERATE = re.compile(r"\bbegin\s*:\s*g_")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|logic|typedef|assert|assume|cover|bind|\`|function|endfunction|always|end|begin|genvar|for|else\s*begin)")


def candidate_lines(units):
    lines = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_sva.sv") or "_pkg" in path.name:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                # Generate conditions are elaborated once and are no one-line fault of the logic
                if SKIP.match(text) or GENERATE.search(text) or not text.strip():
                    continue
                if any(re.search(op, text.split("//")[0]) for op, _ in OPERATORS):
                    kind = "control" if CONTROL.search(text) else "data"
                    lines.append((unit, str(path.relative_to(ROOT)), number, kind, text))
    return lines


def mutate(text):
    code, _, comment = text.partition("//")
    for op, new in OPERATORS:
        if new is None:
            continue
        match = re.search(op, code)
        if match:
            mutated = code[:match.start()] + new + code[match.end():]
            return mutated + (("//" + comment) if comment else "")
    return None


def shuffled(items, seed):
    data = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = f"--random-source=<(yes {seed})"
    out = subprocess.run(["bash", "-c", f"shuf {source}"], input=data, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    """Add rows so that the table holds args.count more, half of all rows in control logic."""
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    pool = [c for c in candidate_lines(args.units) if (c[1], c[4].strip()) not in taken]
    total = len(rows) + args.count
    want = {"control": max(0, (total + 1) // 2 - sum(r["kind"] == "control" for r in rows))}
    want["data"] = max(0, args.count - want["control"])
    want["control"] = args.count - want["data"]
    picked = {"control": [], "data": []}
    for unit, file, number, kind, text in shuffled(pool, args.seed):
        new = mutate(text)
        if new is None or (file, text.strip()) in taken or len(picked[kind]) >= want[kind]:
            continue
        picked[kind].append((unit, file, number, kind, text, new))
        taken.add((file, text.strip()))
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for unit, file, number, kind, text, new in picked["control"] + picked["data"]:
        rows.append({"id": next_id, "unit": unit, "file": file, "line": number, "kind": kind,
                     "old": text.strip(), "new": new.strip(), "test": "", "note": ""})
        print(f"added row {next_id}: {file}:{number} {kind}")
        next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}, "
          f"{sum(r['kind'] == 'control' for r in rows)} in control logic")
    return 0


def locate(row, lines):
    """Index of the line holding the row's old text, nearest the recorded line, or None."""
    old = row["old"].strip()
    hits = [index for index, text in enumerate(lines) if text.strip() == old]
    if not hits:
        return None
    recorded = int(row["line"]) - 1
    return min(hits, key=lambda index: (abs(index - recorded), index))


def unit_tests(unit):
    return [line.split()[0] for line in (ROOT / UNIT_TESTS[unit]).read_text().splitlines()
            if line.strip() and not line.startswith("#")]


def run_mutant(row, timeout):
    """Apply one row to a copy of the tree and run its test, or its unit's list when no test
    is named. Returns an outcome (killed, survived, gone, unbuilt, timeout), the test that
    decided it, the line the text was found on and the seconds taken."""
    began = time.time()
    source = ROOT / row["file"]
    lines = source.read_text().splitlines() if source.exists() else []
    index = locate(row, lines)
    if index is None:
        return "gone", "", 0, 0.0
    work = BUILD / str(row["id"])
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "doc"):
        shutil.copytree(ROOT / folder, work / folder)
    target = work / row["file"]
    lines[index] = lines[index].replace(row["old"].strip(), row["new"].strip())
    target.write_text("\n".join(lines) + "\n")
    env = dict(os.environ, BS_BUILD=str(work / "build"), BS_RUNTIME_CACHE=str(BUILD / "runtime"))
    outcome = ("survived", row["test"])
    for test in ([row["test"]] if row["test"] else unit_tests(row["unit"])):
        command = [sys.executable, "dv/scripts/run_tests.py", "--jobs", "2", "--timeout", str(timeout),
                   "--filter", f"^{test}$"]
        result = subprocess.run(command, cwd=work, env=env, capture_output=True, text=True,
                                stdin=subprocess.DEVNULL)
        (work.parent / f"{row['id']}.log").write_text(result.stdout + result.stderr)
        if "build failed" in result.stdout:
            outcome = ("unbuilt", test)
            break
        if "wall-clock time-out" in result.stdout:
            outcome = ("timeout", test)
            break
        if "0 passed, 1 failed" in result.stdout or "KNOWN  " in result.stdout:
            test_log = work / "build" / f"{test}.log"
            if test_log.exists():
                shutil.copy(test_log, work.parent / f"{row['id']}.{test}.log")
            outcome = ("killed", test)
            break
        if "1 passed, 0 failed" not in result.stdout:
            outcome = ("unbuilt", test)
            break
    shutil.rmtree(work, ignore_errors=True)
    return outcome[0], outcome[1], index + 1, time.time() - began


def run(args):
    units = set(UNITS_FILE.read_text().split()) if UNITS_FILE.exists() else set()
    table = read_table()
    sys.path.insert(0, str(ROOT / "dv" / "scripts"))
    from run_tests import read_known_failures
    known = read_known_failures(ROOT / "doc" / "known_issues.rst")
    rows = [r for r in table if r["unit"] in units and re.search(args.filter, r["id"] + " " + r["unit"])]
    BUILD.mkdir(parents=True, exist_ok=True)
    started = time.time()

    # Rows without a named test run their unit's whole list, so they start first
    order = sorted(rows, key=lambda r: (bool(r["test"]), int(r["id"])))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        outcomes = dict(zip([r["id"] for r in order], pool.map(lambda r: run_mutant(r, args.timeout), order)))

    counts = dict.fromkeys(["killed", "survived", "waived", "gone", "unbuilt", "timeout", "untrusted"], 0)
    survivors = []
    for row in rows:
        outcome, test, found, seconds = outcomes[row["id"]]
        waived = row.get("note", "").startswith("waived")
        where = f"{row['file']}:{found or row['line']}"
        if outcome == "killed" and test in known:
            outcome = "untrusted"
            detail = f"{test} is listed as failing without the fault, so its failure proves nothing"
        elif outcome == "killed":
            detail = f"by {test}"
        elif outcome == "survived" and waived:
            outcome = "waived"
            detail = f"{row['note']}"
        elif outcome == "survived":
            detail = f"{test or 'every test of its unit'} passes with the fault"
            survivors.append(row)
        elif outcome == "gone":
            detail = f"old text no longer in {row['file']}: the row leaves the table and a new one is drawn"
        elif outcome == "unbuilt":
            detail = f"does not build with {test}: the row leaves the table and a new one is drawn"
        else:
            detail = f"{test} ran past {args.timeout} s of wall clock, which is no kill"
        counts[outcome] += 1
        moved = f" (recorded at line {row['line']})" if found and str(found) != row["line"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:6} {outcome:9} {where}{moved} {seconds:5.0f} s  {detail}")
        if args.discover and outcome == "killed" and not row["test"]:
            row["test"] = test
    if args.discover:
        write_table(table)

    waived_rows = [r for r in table if r.get("note", "").startswith("waived")]
    live = len(rows) - counts["gone"] - counts["unbuilt"]
    problems = []
    if len(waived_rows) > MAX_WAIVED:
        problems.append(f"{len(waived_rows)} rows waived, at most {MAX_WAIVED} allowed")
    if not args.filter and live < TABLE_SIZE:
        problems.append(f"{live} live rows, the table needs {TABLE_SIZE}: remove gone or unbuilt rows and "
                        f"add rows with dv/scripts/mutants.py draw --count N UNIT...")
    for problem in problems:
        print("ERROR " + problem)
    if survivors:
        print("survivors: " + ", ".join(f"{r['id']} ({r['unit']}, {r['file']})" for r in survivors))
    print(f"mutants: {len(rows)} run in {time.time() - started:.0f} s with {args.jobs} jobs, "
          + ", ".join(f"{value} {key}" for key, value in counts.items()))
    failed = sum(counts[k] for k in ("survived", "gone", "unbuilt", "timeout", "untrusted")) + len(problems)
    print(f"{counts['killed']} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="add rows to the table")
    p_draw.add_argument("--count", type=int, default=TABLE_SIZE)
    p_draw.add_argument("--seed", default="balasore")
    p_draw.add_argument("units", nargs="+")
    p_run = sub.add_parser("run", help="run every row against its test")
    p_run.add_argument("--discover", action="store_true",
                       help="run rows without a test against their unit's list and record the catching test")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test run")
    p_run.add_argument("--filter", default="", help="regular expression on 'id unit'")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
