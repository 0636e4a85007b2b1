#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.tsv, and run each against its catching test.

draw: shuffles the candidate lines of the units' RTL with shuf from a fixed seed, keeps the
rows half in control logic, and gives each line the first operator of the fixed list that
applies. Rows are only ever added. run: finds each row's old text in its file (the
occurrence nearest the recorded line), applies the fault to a copy of the tree, builds the
test's file list as the test run does and runs the row's test there. The fault is killed
when that test fails on a check, an assertion or the testbench's cycle watchdog; a build
error or a wall-clock time-out is no kill. A row whose note starts with "equivalent" names
an equivalence proof as its test instead, and passes when the proof holds."""
import argparse
import csv
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "table.tsv"
UNITS_FILE = ROOT / "dv" / "mutants" / "units.txt"
EXTRA_TESTS = ROOT / "dv" / "mutants" / "tests.txt"
BUILD = Path(os.environ.get("BS_BUILD", ROOT / "build" / "mutants")).resolve()
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]
TABLE_SIZE = 30
MIN_UNIT_ROWS = 4
REQUIRED_UNITS = ["iig", "det", "nms", "msr", "adm", "sched", "sri", "ori", "desc", "norm", "wr", "regs", "match"]
MAX_WAIVED = 2
UNIT_TESTS = {
    "iig": "dv/unit/fe/tests.txt", "det": "dv/unit/fe/tests.txt", "nms": "dv/unit/fe/tests.txt",
    "msr": "dv/unit/msr/tests.txt", "adm": "dv/unit/adm/tests.txt", "sched": "dv/unit/sched/tests.txt",
    "sri": "dv/unit/ori/tests.txt", "ori": "dv/unit/ori/tests.txt", "desc": "dv/unit/desc/tests.txt",
    "norm": "dv/unit/desc/tests.txt", "engine": "dv/unit/desc/tests.txt", "wr": "dv/unit/wr/tests.txt",
    "regs": "dv/unit/regs/tests.txt",
    "match": "dv/unit/match/tests_engine.txt dv/unit/match/tests_table.txt",
}
# Folders a test build reads
TREE = ["rtl", "dv", "syn/models"]
# Mutant builds take the flags of the CI test run, coverage included, so that the objects
# of its builds can be reused
COVERAGE = True
# A reversed part select is illegal, and slang stops on it, but Verilator only warns and
# simulates something. A fault that makes one does not build. An index out of range is
# legal and stays a fault.
ILLEGAL = re.compile(r"%Warning-SELRANGE: .*Slice range has ascending bit ordering")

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
# Declarations of a named type with packed dimensions, such as "bs_point_t [N-1:0] head;"
DECLARATION = re.compile(r"^\s*[a-z_][\w:]*\s*(\[[^\]]*\]\s*)+[a-z_]\w*\s*(\[[^\]]*\]\s*)*(;|,)\s*(//.*)?$")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|logic|typedef|assert|assume|cover|bind|\`|function|endfunction|always|end|begin|genvar|for|else\s*begin)")


def changed_lines(path, since):
    """Numbers of the lines of the file that were added or changed after the given commit."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        numbers.update(range(int(start), int(start) + int(count or 1)))
    return numbers


def candidate_lines(units, exclude=(), since=None):
    lines = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            # Checkers and their bindings are no logic of the unit
            if path.name.endswith(("_sva.sv", "_bind.sv")) or "_pkg" in path.name:
                continue
            if str(path.relative_to(ROOT)) in exclude:
                continue
            changed = changed_lines(path, since) if since else None
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if changed is not None and number not in changed:
                    continue
                # Generate conditions are elaborated once and are no one-line fault of the logic
                if SKIP.match(text) or GENERATE.search(text) or DECLARATION.match(text) or not text.strip():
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


def drawn(row):
    """Rows picked by hand for a property are not part of the drawn count."""
    return not row.get("note", "").startswith("property")


def draw(args):
    """Add args.count rows over the given units, half of all rows in control logic, or with
    --per-unit, enough rows for each unit to hold that many drawn rows, half of them in
    control logic. Units are filled in the order given."""
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    if args.per_unit:
        wants = []
        for unit in args.units:
            own = [r for r in rows if r["unit"] == unit and drawn(r)]
            need = max(0, args.per_unit - len(own))
            control = min(need, max(0, (args.per_unit + 1) // 2 - sum(r["kind"] == "control" for r in own)))
            wants.append(([unit], {"control": control, "data": need - control}))
    else:
        total = len(rows) + args.count
        control = max(0, (total + 1) // 2 - sum(r["kind"] == "control" for r in rows))
        data = max(0, args.count - control)
        wants = [(args.units, {"control": args.count - data, "data": data})]
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for units, want in wants:
        pool = [c for c in candidate_lines(units, args.exclude, args.since) if (c[1], c[4].strip()) not in taken]
        picked = {"control": [], "data": []}
        for unit, file, number, kind, text in shuffled(pool, args.seed):
            new = mutate(text)
            if new is None or (file, text.strip()) in taken or len(picked[kind]) >= want[kind]:
                continue
            picked[kind].append((unit, file, number, kind, text, new))
            taken.add((file, text.strip()))
        for unit, file, number, kind, text, new in picked["control"] + picked["data"]:
            rows.append({"id": next_id, "unit": unit, "file": file, "line": number, "kind": kind,
                         "old": text.strip(), "new": new.strip(), "test": "", "note": ""})
            print(f"added row {next_id}: {file}:{number} {kind}")
            next_id += 1
        short = sum(want.values()) - len(picked["control"]) - len(picked["data"])
        if short:
            print(f"ERROR {' '.join(units)}: {short} lines short of the rows wanted")
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}, "
          f"{sum(r['kind'] == 'control' for r in rows)} in control logic")
    return 0


def proof_outcome(row, outcome):
    """A row noted as equivalent names a proof as its test, which passes when the proof holds."""
    if row.get("note", "").startswith("equivalent") and outcome in ("killed", "survived"):
        return "equivalent" if outcome == "survived" else "unproved"
    return outcome


def locate(row, lines):
    """Index of the line holding the row's old text, nearest the recorded line, or None."""
    old = row["old"].strip()
    hits = [index for index, text in enumerate(lines) if text.strip() == old]
    if not hits:
        return None
    recorded = int(row["line"]) - 1
    return min(hits, key=lambda index: (abs(index - recorded), index))


class ObjectCache:
    """Compiled objects of this run by the content they were compiled from. A one-line fault
    changes one or two of Verilator's C++ files, so a build of a file list that was built
    before compiles only those and copies the rest. An object is reused only when its own
    file, the files it includes and every header of the build are the same, with the same
    compiler and flags."""

    def __init__(self, folder, make_flags, keep):
        self.folder = folder
        if not keep:
            shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True, exist_ok=True)
        compiler = subprocess.run(["c++", "--version"], capture_output=True, text=True).stdout
        self.salt = "\n".join([compiler] + make_flags)
        self.locks = {}
        self.seeded = set()
        self.lock = threading.Lock()

    def seed_lock(self, key):
        """The first build of a file list compiles everything, so later builds of the same
        list wait for it rather than compile everything again."""
        with self.lock:
            return self.locks.setdefault(key, threading.Lock())

    def keys(self, mdir, prefix):
        shared = hashlib.sha1(self.salt.encode())
        for path in sorted(mdir.glob("*.h")) + [mdir / f"{prefix}.mk", mdir / f"{prefix}_classes.mk"]:
            shared.update(path.name.encode() + b"\0" + path.read_bytes())
        keys = {}
        for name in ("fast", "slow"):
            keys[f"{prefix}__pch.h.{name}.gch"] = hashlib.sha1(shared.digest() + name.encode()).hexdigest()
        for source in sorted(mdir.glob("*.cpp")):
            digest = hashlib.sha1(shared.digest() + source.name.encode())
            text = source.read_bytes()
            digest.update(text)
            for included in re.findall(rb'^#include "([^"/]+\.cpp)"', text, re.M):
                digest.update((mdir / included.decode()).read_bytes())
            keys[source.stem + ".o"] = digest.hexdigest()
        names, runtime_key = run_tests.runtime_objects(mdir, prefix)
        for name in names:
            keys[name + ".o"] = hashlib.sha1((runtime_key + name + self.salt).encode()).hexdigest()
        return keys

    def fetch(self, mdir, keys):
        """Copy every cached object into the build, dated now so that make keeps them."""
        now = time.time()
        reused = 0
        for name, key in sorted(keys.items(), key=lambda item: not item[0].endswith(".gch")):
            cached = self.folder / key
            if cached.exists():
                shutil.copyfile(cached, mdir / name)
                os.utime(mdir / name, (now, now))
                reused += 1
        return reused

    def seed_from(self, mdir, prefix, key):
        """Take the objects of a finished test build of the same file list."""
        if not (mdir / "sim").exists():
            return False
        self.store(mdir, self.keys(mdir, prefix))
        self.seeded.add(key)
        return True

    def store(self, mdir, keys):
        for name, key in keys.items():
            if (mdir / name).exists() and not (self.folder / key).exists():
                part = self.folder / f"{key}.{threading.get_ident()}"
                shutil.copyfile(mdir / name, part)
                part.replace(self.folder / key)


def build(work, test, cache, make_flags):
    """Verilate the test's file list in the mutated copy and compile it, reusing the objects
    of earlier builds of this run. Returns the binary or None, the log text and the seconds
    spent in Verilator and in the C++ compile."""
    # The same folder depth as the test build, because Verilator's makefile names the source
    # folders relative to it and the objects are matched by content
    test_dir = run_tests.build_dir(test["flist"], COVERAGE)
    mdir = work / (test_dir.relative_to(ROOT) if test_dir.is_relative_to(ROOT) else Path("build") / test_dir.name)
    prefix = "V" + test["top"]
    cmd = run_tests.verilator_command(test["flist"], test["top"], mdir, COVERAGE, True)
    mdir.mkdir(parents=True, exist_ok=True)
    began = time.time()
    result = subprocess.run(cmd, cwd=work, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    log = " ".join(cmd) + "\n" + result.stdout + result.stderr
    verilated = time.time()
    if result.returncode != 0 or ILLEGAL.search(log):
        return None, log, verilated - began, 0.0
    run_tests.slow_initial(mdir, prefix)
    key = (test["flist"], test["top"])
    lock = cache.seed_lock(key)
    lock.acquire()
    holding = key not in cache.seeded
    if not holding:
        lock.release()
    try:
        keys = cache.keys(mdir, prefix)
        reused = cache.fetch(mdir, keys)
        make = ["make", "-C", str(mdir), "-f", f"{prefix}.mk", "-j", str(run_tests.BUILD_JOBS)] + make_flags
        result = subprocess.run(make, cwd=work, capture_output=True, text=True, stdin=subprocess.DEVNULL)
        log += f"{reused} of {len(keys)} objects reused\n" + " ".join(make) + "\n" + result.stdout + result.stderr
        if result.returncode == 0:
            cache.store(mdir, keys)
            cache.seeded.add(key)
    finally:
        if holding:
            lock.release()
    compiled = time.time()
    binary = mdir / "sim" if result.returncode == 0 else None
    return binary, log, verilated - began, compiled - verilated


def run_test(work, test, binary, timeout):
    """Run one test as the test runner would. Returns (passed, timed out, output)."""
    if test["flist"] == "cmd":
        command = ["bash", "-c", " ".join([test["top"]] + test["args"])]
        # An equivalence proof reads the unchanged RTL from the tree itself
        env = dict(os.environ, BS_BUILD=str(work / "build"), BS_GOLD=str(ROOT))
    else:
        command = [str(binary)] + test["args"]
        env = None
    process = subprocess.Popen(command, cwd=work, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, stdin=subprocess.DEVNULL, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        output, _ = process.communicate()
        return False, True, output
    if test["flist"] == "cmd":
        return process.returncode == 0, False, output
    # The gate-level testbenches close with PASS or FAIL and their own name
    passed = (process.returncode == 0 and ("TEST PASSED" in output or f"PASS {test['top']}" in output)
              and "TEST FAILED" not in output and f"FAIL {test['top']}" not in output)
    return passed, False, output


def unit_tests(unit, tests, earlier):
    """A unit's tests, cheapest first: the unit's own tests, then by the times of an earlier
    test run where given, else the tests of the list's first build first, shortest cycle
    count first."""
    names = [line.split()[0] for path in UNIT_TESTS[unit].split() for line in (ROOT / path).read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    builds = []
    for name in names:
        if tests[name]["flist"] not in builds:
            builds.append(tests[name]["flist"])

    def cost(name):
        cycles = [int(n) for n in re.findall(r"cycles=(\d+)", " ".join(tests[name]["args"]))]
        return (not name.startswith(unit + "_"), earlier.get(("test", name), 0.0), builds.index(tests[name]["flist"]),
                max(cycles + [0]), names.index(name))
    return sorted(names, key=cost)


def run_mutant(row, tests, cache, args, earlier):
    """Apply one row to a copy of the tree and run its test, or with --discover its unit's
    tests, cheapest first, until one fails. Returns an outcome (killed, survived, gone,
    unbuilt, timeout), the test that decided it, the line the text was found on and the
    seconds taken in Verilator, the compiler and the test."""
    began = time.time()
    spent = {"verilate": 0.0, "compile": 0.0, "run": 0.0}
    source = ROOT / row["file"]
    lines = source.read_text().splitlines() if source.exists() else []
    index = locate(row, lines)
    if index is None:
        return "gone", "", 0, spent, 0.0
    work = BUILD / str(row["id"])
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for folder in TREE:
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, work / folder)
    lines[index] = lines[index].replace(row["old"].strip(), row["new"].strip())
    (work / row["file"]).write_text("\n".join(lines) + "\n")
    names = [row["test"]] if row["test"] else unit_tests(row["unit"], tests, earlier)
    outcome = ("survived", row["test"])
    binaries = {}
    log = []
    for name in names:
        if name not in tests:
            outcome = ("unbuilt", f"{name} (in no test list)")
            break
        test = tests[name]
        key = (test["flist"], test["top"])
        if test["flist"] != "cmd" and key not in binaries:
            binary, text, verilate, compile_ = build(work, test, cache, args.make_flags)
            spent["verilate"] += verilate
            spent["compile"] += compile_
            binaries[key] = binary
            log.append(text)
        if test["flist"] != "cmd" and binaries[key] is None:
            outcome = ("unbuilt", name)
            break
        started = time.time()
        passed, timed_out, output = run_test(work, test, binaries.get(key), args.timeout)
        spent["run"] += time.time() - started
        log.append(f"{name}: {'passed' if passed else 'time-out' if timed_out else 'failed'}\n{output}")
        if timed_out:
            outcome = ("timeout", name)
            break
        if not passed:
            outcome = ("killed", name)
            break
    (BUILD / f"{row['id']}.log").write_text("\n".join(log))
    shutil.rmtree(work, ignore_errors=True)
    return outcome[0], outcome[1], index + 1, spent, time.time() - began


def interleaved(rows, tests):
    """Rows ordered so that the first row of every build comes early and the builds that
    follow find its objects."""
    groups = {}
    for row in sorted(rows, key=lambda r: int(r["id"])):
        test = tests.get(row["test"])
        groups.setdefault((test["flist"], test["top"]) if test else ("", row["unit"]), []).append(row)
    order = []
    depth = max((len(g) for g in groups.values()), default=0)
    for position in range(depth):
        order += [group[position] for group in groups.values() if position < len(group)]
    # Rows without a named test may run several tests, so they start first
    return sorted(order, key=lambda r: bool(r["test"]))


def run(args):
    units = set(UNITS_FILE.read_text().split()) if UNITS_FILE.exists() else set()
    table = read_table()
    known = run_tests.read_known_failures(ROOT / "doc" / "known_issues.rst")
    tests = {t["name"]: t for t in run_tests.read_tests(ROOT / "dv" / "tests.txt") + run_tests.read_tests(EXTRA_TESTS)}
    earlier = {}
    if args.times:
        run_tests.BUILD = Path(args.times).resolve()
        earlier = run_tests.read_times()
    rows = [r for r in table if r["unit"] in units and re.search(args.filter, r["id"] + " " + r["unit"])]
    BUILD.mkdir(parents=True, exist_ok=True)
    args.make_flags = [f"OPT_FAST={args.opt}" if flag.startswith("OPT_FAST=") and args.opt else flag
                       for flag in run_tests.MAKE_FLAGS]
    cache = ObjectCache(BUILD / "objects", args.make_flags, args.keep_objects)
    started = time.time()

    # Objects of the test run's builds, so that no file list is compiled whole again
    lists = {(tests[r["test"]]["flist"], tests[r["test"]]["top"]) for r in rows if r["test"] in tests}
    reused = [key for key in sorted(lists) if key[0] != "cmd"
              and cache.seed_from(run_tests.build_dir(key[0], COVERAGE), "V" + key[1], key)]
    print(f"objects of {len(reused)} of {len(lists)} file lists taken from the test builds in "
          f"{run_tests.BUILD.relative_to(ROOT) if run_tests.BUILD.is_relative_to(ROOT) else run_tests.BUILD}",
          flush=True)

    order = interleaved(rows, tests)
    print_lock = threading.Lock()

    def one(row):
        result = run_mutant(row, tests, cache, args, earlier)
        with print_lock:
            outcome, test, _, spent, seconds = result
            if args.discover and outcome == "killed" and not row["test"]:
                row["test"] = test
                write_table(table)
            print(f"finished {row['id']:>3} {proof_outcome(row, outcome):9} {test:22} {seconds:5.0f} s (verilate "
                  f"{spent['verilate']:.0f}, compile {spent['compile']:.0f}, run {spent['run']:.0f})", flush=True)
        return result

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = dict(zip([r["id"] for r in order], pool.map(one, order)))

    counts = dict.fromkeys(["killed", "survived", "equivalent", "unproved", "waived", "gone", "unbuilt", "timeout",
                            "untrusted"], 0)
    survivors = []
    live_units = {}
    for row in rows:
        outcome, test, found, spent, seconds = outcomes[row["id"]]
        waived = row.get("note", "").startswith("waived")
        where = f"{row['file']}:{found or row['line']}"
        if proof_outcome(row, outcome) != outcome:
            outcome = proof_outcome(row, outcome)
            detail = f"{test} {'proves' if outcome == 'equivalent' else 'does not prove'} the fault equivalent"
        elif outcome == "killed" and test in known:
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
        if outcome not in ("gone", "unbuilt") and drawn(row):
            live_units[row["unit"]] = live_units.get(row["unit"], 0) + 1
        moved = f" (recorded at line {row['line']})" if found and str(found) != row["line"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:6} {outcome:9} {where}{moved} {seconds:5.0f} s  {detail}")

    waived_rows = [r for r in table if r.get("note", "").startswith("waived")]
    live = len(rows) - counts["gone"] - counts["unbuilt"]
    problems = []
    if len(waived_rows) > MAX_WAIVED:
        problems.append(f"{len(waived_rows)} rows waived, at most {MAX_WAIVED} allowed")
    if not args.filter and live < TABLE_SIZE:
        problems.append(f"{live} live rows, the table needs {TABLE_SIZE}: remove gone or unbuilt rows and "
                        f"add rows with dv/scripts/mutants.py draw --count N UNIT...")
    short = [u for u in REQUIRED_UNITS if live_units.get(u, 0) < MIN_UNIT_ROWS]
    if not args.filter and short:
        problems.append(f"fewer than {MIN_UNIT_ROWS} live drawn rows for {' '.join(short)}: add rows with "
                        f"dv/scripts/mutants.py draw --per-unit {MIN_UNIT_ROWS} UNIT...")
    for problem in problems:
        print("ERROR " + problem)
    if survivors:
        print("survivors: " + ", ".join(f"{r['id']} ({r['unit']}, {r['file']})" for r in survivors))
    total = {key: sum(outcomes[r["id"]][3][key] for r in rows) for key in ("verilate", "compile", "run")}
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {len(rows)} run in {time.time() - started:.0f} s with {args.jobs} jobs, "
          f"{usage.ru_utime + usage.ru_stime:.0f} processor seconds (Verilator {total['verilate']:.0f} s, "
          f"compile {total['compile']:.0f} s, tests {total['run']:.0f} s, summed over rows), "
          + ", ".join(f"{value} {key}" for key, value in counts.items()))
    failed = sum(counts[k] for k in ("survived", "unproved", "gone", "unbuilt", "timeout", "untrusted")) + len(problems)
    print(f"{counts['killed'] + counts['equivalent']} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="add rows to the table")
    p_draw.add_argument("--count", type=int, default=TABLE_SIZE)
    p_draw.add_argument("--per-unit", type=int, default=0,
                        help="draw for each unit until it holds this many drawn rows (instead of --count)")
    p_draw.add_argument("--exclude", action="append", default=[], metavar="FILE",
                        help="leave out a file, for example one under change")
    p_draw.add_argument("--since", metavar="COMMIT",
                        help="draw only from lines added or changed after this commit")
    p_draw.add_argument("--seed", default="balasore")
    p_draw.add_argument("units", nargs="+")
    p_run = sub.add_parser("run", help="run every row against its test")
    p_run.add_argument("--discover", action="store_true",
                       help="run rows without a test against their unit's list and record the catching test")
    p_run.add_argument("--times", help="folder of an earlier test run whose times.tsv orders --discover, "
                                       "cheapest test first")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                       help="rows run at once, each with one make job")
    p_run.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test run")
    p_run.add_argument("--opt", default="",
                       help="C++ optimization of the model's evaluation code instead of the test runner's, "
                            "which leaves no test build objects to reuse")
    p_run.add_argument("--filter", default="", help="regular expression on 'id unit'")
    p_run.add_argument("--keep-objects", action="store_true",
                       help="start from the objects of the last run instead of none")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
