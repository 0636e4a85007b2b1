#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.tsv, and run them against their tests.

draw: picks lines with shuf from a fixed seed across the units' RTL, half of them in
control logic, and gives each the first operator of the fixed list that applies. Rows
are only ever added. run: applies each row whose unit is in dv/mutants/units.txt to a
copy of the tree and runs its test; the fault is killed when the test fails."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
UNITS_FILE = ROOT / "dv" / "mutants" / "units.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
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
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|logic|typedef|assert|assume|cover|bind|\`|function|endfunction|always|end|begin|genvar|for|else\s*begin)")


def candidate_lines(units):
    lines = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_sva.sv") or "_pkg" in path.name:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or not text.strip():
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
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidate_lines(args.units) if (c[1], str(c[2])) not in taken]
    picked = {"control": [], "data": []}
    for unit, file, number, kind, text in shuffled(pool, args.seed):
        new = mutate(text)
        if new is None or unit not in args.units:
            continue
        if len(picked[kind]) >= args.count // 2 + (kind == "control") * (args.count % 2):
            continue
        picked[kind].append((unit, file, number, kind, text, new))
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for unit, file, number, kind, text, new in picked["control"] + picked["data"]:
        rows.append({"id": next_id, "unit": unit, "file": file, "line": number, "kind": kind,
                     "old": text.strip(), "new": new.strip(), "test": "", "note": ""})
        next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def run_mutant(row, jobs):
    """Apply one row to a copy of the tree and run its test, or its unit's whole list when
    no test is named yet. Returns killed, survived or unbuilt, and the catching test."""
    work = ROOT / "build" / "mutants" / str(row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    target = work / row["file"]
    lines = target.read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        shutil.rmtree(work, ignore_errors=True)
        return "gone", ""
    lines[index] = lines[index].replace(row["old"], row["new"])
    target.write_text("\n".join(lines) + "\n")
    env = dict(os.environ, BS_BUILD=str(work / "build"))
    if row["test"]:
        candidates = [row["test"]]
    else:
        candidates = [line.split()[0] for line in (ROOT / UNIT_TESTS[row["unit"]]).read_text().splitlines()
                      if line.strip() and not line.startswith("#")]
    outcome = ("survived", row["test"])
    for test in candidates:
        command = [sys.executable, "dv/scripts/run_tests.py", "--jobs", str(jobs), "--filter", f"^{test}$"]
        result = subprocess.run(command, cwd=work, env=env, capture_output=True, text=True)
        if "build failed" in result.stdout:
            outcome = ("unbuilt", "")
            break
        if "0 passed, 1 failed" in result.stdout and "time-out" not in result.stdout:
            outcome = ("killed", test)
            break
    shutil.rmtree(work, ignore_errors=True)
    return outcome


def run(args):
    units = set(UNITS_FILE.read_text().split()) if UNITS_FILE.exists() else set()
    table = read_table()
    waived = [r for r in table if r.get("note", "").startswith("waived")]
    for row in waived:
        print(f"mutant {row['id']} {row['unit']} waived: {row['note']}")
    rows = [r for r in table if r["unit"] in units and (r["test"] or args.discover) and r not in waived]
    killed = survived = 0
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        outcomes = list(pool.map(lambda r: run_mutant(r, args.jobs), rows))
    for row, (outcome, test) in zip(rows, outcomes):
        if outcome in ("gone", "unbuilt"):
            print(f"mutant {row['id']} {row['unit']}: {outcome}, its row leaves the table")
            table = [r for r in table if r["id"] != row["id"]]
            continue
        if args.discover and outcome == "killed":
            row["test"] = test
        killed += outcome == "killed"
        survived += outcome == "survived"
        print(f"mutant {row['id']} {row['unit']} {outcome} by {test or row['test'] or 'its unit tests'}")
        sys.stdout.flush()
    if args.discover:
        write_table(table)
    print(f"{killed} passed, {survived} failed")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="balasore")
    p_draw.add_argument("units", nargs="+")
    p_run = sub.add_parser("run")
    p_run.add_argument("--discover", action="store_true")
    p_run.add_argument("--jobs", type=int, default=2)
    p_run.add_argument("--parallel", type=int, default=3)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
