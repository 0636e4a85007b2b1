#!/usr/bin/env python3
"""Build and run the tests listed in dv/tests.txt with Verilator, then print a summary."""
import argparse
import hashlib
import heapq
import itertools
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("BS_BUILD", ROOT / "build" / "tests")).resolve()
# Warnings do not stop a test build, but an elaboration-time $error of a checker does.
# Functions are cut at 1,000 statements, because gcc's time grows faster than a function's
# length. That took the evaluation code of the default top-level build from 291 to 213
# processor seconds at -O1, and its tests ran as fast as before.
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Werror-USERERROR", "-Wno-lint",
    "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "--output-split-cfuncs", "1000",
    "--Mdir",
]
# The model's evaluation code gets -O1 and Verilator's runtime -O2. The default top-level
# build with coverage took 1,455 processor seconds to compile at -O2 and 847 at -O1, and its
# tests ran about 15 % faster at -O2, which its tests do not earn back. The run-once
# construction code (Verilator's "slow" files) keeps Verilator's default of no optimization.
MAKE_FLAGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O2", "OPT_SLOW="]
COVERAGE_FLAGS = [
    "--coverage-line", "--coverage-user", "-CFLAGS", "-DVL_USER_FATAL", "dv/coverage/coverage.vlt",
    "dv/coverage/cov_fatal.cpp", "-f", "dv/coverage/cover_points.f",
]
# Top-level builds left without coverage. They run the RTL of the default build under other
# parameters, and the merged figure and the test plan cover points are reached without them.
PLAIN_BUILDS = {"dv/top/tb_layout.f", "dv/top/tb_one_engine.f", "dv/top/tb_upright.f", "dv/top/tb_octave1.f"}
# Verilator's -j also sets its default of two grouped C++ files per build
VERILATE_JOBS = 2
# Small C++ files, none of them grouped, for the file lists that mutant rows build, so that
# a mutant build compiles only the files that its fault changes and reuses the rest of the
# test build. The other builds keep the grouped files, which compile faster.
SMALL_FILES = ["--output-groups", "0", "--output-split", "3000"]
# C++ files of at least INITIAL_LINES lines, nearly all of them initial processes, are
# compiled as construction code. A testbench's initial process holds every task that its
# tests call, inlined at each call, and gcc's time over one function grows faster than its
# length: gcc took 1,030 processor seconds over the matcher testbench's 347,000-line process
# at -O1 and 70 without optimization, and its tests ran as fast.
INITIAL_LINES = 10000
INITIAL_SHARE = 0.9
DEFINITION = re.compile(r"^[A-Za-z][\w:<>*&, ]*?([\w:]+)\(.*\)\s*\{$")
MUTANT_TABLE = ROOT / "dv" / "mutants" / "table.tsv"
MUTANT_TESTS = ROOT / "dv" / "mutants" / "tests.txt"
# Each compile takes one slot and one make job, so that two builds share two cores and
# neither core waits on a build's single-threaded steps
BUILD_JOBS = 1
CPU = {}


def measured(cmd, timeout=None, **kwargs):
    """subprocess.run with the processor seconds of the command and its children kept in CPU."""
    process = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               stdin=subprocess.DEVNULL, start_new_session=True, **kwargs)
    timer = threading.Timer(timeout, lambda: os.killpg(process.pid, 9)) if timeout else None
    if timer:
        timer.start()
    output = process.stdout.read()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    timed_out = bool(timer) and not timer.is_alive() and process.returncode == -9
    if timer:
        timer.cancel()
    CPU[tuple(cmd[:1] + cmd[-1:])] = usage.ru_utime + usage.ru_stime
    return process.returncode, output, timed_out, usage.ru_utime + usage.ru_stime


def read_tests(path):
    tests = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if fields[0] == "include":
            tests += read_tests(ROOT / fields[1])
            continue
        tests.append({"name": fields[0], "flist": fields[1], "top": fields[2], "args": fields[3:]})
    return tests


def read_known_failures(path):
    known = set()
    if not path.exists():
        return known
    in_section = False
    for line in path.read_text().splitlines():
        if line.strip() == "Failing tests":
            in_section = True
            continue
        if in_section and re.match(r"^[A-Z][A-Za-z ]+$", line.strip()) and not line.startswith(" "):
            in_section = False
        match = re.match(r"^\s*\* - ``([A-Za-z0-9_]+)``", line)
        if in_section and match:
            known.add(match.group(1))
    return known


def instrumented(flist, coverage):
    """True when a build of flist gets coverage in a run with coverage on."""
    return coverage and flist not in PLAIN_BUILDS


def mutant_lists():
    """File lists built by the rows of the mutation table."""
    if not MUTANT_TABLE.exists():
        return set()
    tests = {t["name"]: t["flist"] for t in read_tests(ROOT / "dv" / "tests.txt")}
    if MUTANT_TESTS.exists():
        tests.update({t["name"]: t["flist"] for t in read_tests(MUTANT_TESTS)})
    rows = MUTANT_TABLE.read_text().splitlines()[1:]
    return {tests[row.split("\t")[7]] for row in rows if len(row.split("\t")) > 7 and row.split("\t")[7] in tests}


def build_dir(flist, coverage):
    return BUILD / (Path(flist).stem + "_" + Path(flist).parent.name
                    + ("_cov" if instrumented(flist, coverage) else ""))


def verilator_command(flist, top, mdir, coverage, small_files):
    """The Verilator command of a test build, which mutant builds repeat so that their
    objects match."""
    cmd = ["verilator"] + (SMALL_FILES if small_files else []) + VERILATOR_FLAGS + [str(mdir), "--top-module", top]
    cmd += (COVERAGE_FLAGS if instrumented(flist, coverage) else [])
    return cmd + ["-f", flist, "-j", str(VERILATE_JOBS), "-o", "sim"]


def runtime_objects(mdir, prefix):
    """Verilator's runtime objects of one build and a key for the flags they depend on."""
    classes = (mdir / f"{prefix}_classes.mk").read_text().splitlines()
    names, settings, listing = [], [], False
    for line in classes:
        if re.match(r"^VM_GLOBAL_(FAST|SLOW) \+=", line):
            listing = True
            continue
        if listing and line.startswith("  "):
            names.append(line.strip(" \\"))
            continue
        listing = False
        if re.match(r"^VM_\w+ = \S", line) and not line.startswith("VM_PARALLEL_BUILDS"):
            settings.append(line)
    top_mk = (mdir / f"{prefix}.mk").read_text()
    flags = re.search(r"^VM_USER_CFLAGS = \\\n((?:  .*\n)*)", top_mk, re.M)
    settings.append(flags.group(1) if flags else "")
    settings += MAKE_FLAGS
    return [name for name in names if name], hashlib.sha1("\n".join(settings).encode()).hexdigest()[:16]


def slow_initial(mdir, prefix):
    """Move the files of initial processes from Verilator's fast list, or from the grouped
    file that includes them, to its slow list, and return their names."""
    path = mdir / f"{prefix}_classes.mk"
    text = path.read_text()
    block = re.search(r"^VM_CLASSES_FAST \+= \\\n((?:  .*\n)*)", text, re.M)
    moved = []
    for name in block.group(1).replace("\\", " ").split():
        source = mdir / f"{name}.cpp"
        grouped = re.findall(r'^#include "(\w+)\.cpp"$', source.read_text(), re.M)
        for member in grouped or [name]:
            lines = (mdir / f"{member}.cpp").read_text().splitlines()
            current, initial = "", 0
            for line in lines:
                match = DEFINITION.match(line)
                if match:
                    current = match.group(1)
                initial += "___eval_initial__" in current
            if len(lines) < INITIAL_LINES or initial < INITIAL_SHARE * len(lines):
                continue
            moved.append(member)
            if grouped:
                source.write_text(source.read_text().replace(f'#include "{member}.cpp"\n', ""))
    if moved:
        fast = "".join(line for line in block.group(1).splitlines(keepends=True)
                       if line.strip(" \\\n") not in moved)
        text = text[:block.start(1)] + fast + text[block.end(1):]
        text = text.replace("VM_CLASSES_SLOW += \\\n", "VM_CLASSES_SLOW += \\\n"
                            + "".join(f"  {name} \\\n" for name in moved), 1)
        path.write_text(text)
    return moved


def build(flist, top, jobs, coverage, small_files):
    """Verilate, then compile with make. Verilator's own runtime objects depend only on the
    compile flags, so they are compiled once per set of flags and copied into later builds."""
    mdir = build_dir(flist, coverage)
    prefix = "V" + top
    cmd = verilator_command(flist, top, mdir, coverage, small_files)
    log = mdir.parent / (mdir.name + ".build.log")
    log.parent.mkdir(parents=True, exist_ok=True)
    returncode, output, _, cpu = measured(cmd, cwd=ROOT)
    text = " ".join(cmd) + "\n" + output
    if returncode == 0:
        moved = slow_initial(mdir, prefix)
        if moved:
            text += f"compiled as construction code: {' '.join(moved)}\n"
        names, key = runtime_objects(mdir, prefix)
        cache = Path(os.environ.get("BS_RUNTIME_CACHE", BUILD / "runtime")) / key
        for name in names:
            if (cache / f"{name}.o").exists():
                shutil.copyfile(cache / f"{name}.o", mdir / f"{name}.o")
        make = ["make", "-C", str(mdir), "-f", f"{prefix}.mk", "-j", str(jobs)] + MAKE_FLAGS
        returncode, output, _, make_cpu = measured(make, cwd=ROOT)
        text += " ".join(make) + "\n" + output
        cpu += make_cpu
        if returncode == 0:
            cache.mkdir(parents=True, exist_ok=True)
            for name in names:
                if not (cache / f"{name}.o").exists():
                    part = cache / f"{name}.o.{os.getpid()}.{threading.get_ident()}"
                    shutil.copyfile(mdir / f"{name}.o", part)
                    part.replace(cache / f"{name}.o")
    log.write_text(text)
    return (mdir / "sim") if returncode == 0 else None, log, cpu


def run_command(test, timeout):
    """A test given as a shell command passes when the command exits 0."""
    log = BUILD / (test["name"] + ".log")
    command = " ".join([test["top"]] + test["args"])
    env = dict(os.environ, BS_BUILD=str(BUILD))
    returncode, output, timed_out, cpu = measured(["bash", "-c", command], timeout, cwd=ROOT, env=env)
    ok = returncode == 0 and not timed_out
    reason = f"wall-clock time-out after {timeout} s" if timed_out else f"exit {returncode}, see {log}"
    log.write_text(output)
    return ok, "" if ok else reason, cpu


def run_one(test, binary, build_log, timeout, coverage):
    log = BUILD / (test["name"] + ".log")
    if test["flist"] == "cmd":
        return run_command(test, timeout)
    if binary is None:
        return False, f"build failed, see {build_log}", 0.0
    args = test["args"]
    if coverage:
        args = args + ["+verilator+coverage+file+" + str(BUILD / "coverage" / (test["name"] + ".dat"))]
    returncode, output, timed_out, cpu = measured([str(binary)] + args, timeout, cwd=ROOT)
    ok = returncode == 0 and not timed_out and "TEST PASSED" in output and "TEST FAILED" not in output
    reason = "" if ok else (f"wall-clock time-out after {timeout} s" if timed_out
                            else f"exit {returncode}, see {log}")
    log.write_text(output)
    return ok, reason, cpu


def guess(test):
    """Rough processor seconds of a test that has no earlier time: top-level tests with a
    cycle limit are the longest."""
    args = " ".join(test["args"])
    if test["flist"].startswith("dv/top/"):
        return 600.0 if ("max_cycles" in args or "perf" in args or "share" in args) else 300.0
    return 100.0 if "cycles" in args else 30.0


def read_times():
    """Processor times of an earlier run, used only to start the longest work first."""
    times = {}
    path = BUILD / "times.tsv"
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) >= 4:
                times[(fields[0], fields[1])] = float(fields[3])
    return times


class Scheduler:
    """Job slots shared by compiles (two slots each) and test runs (one slot each)."""

    def __init__(self, jobs, max_runs):
        self.jobs = jobs
        self.free = jobs
        self.runs = max_runs
        self.builds_waiting = 0
        self.waiting = []
        self.tickets = itertools.count()
        self.lock = threading.Condition()

    def acquire(self, slots, run=False, rank=0.0):
        """Compiles go ahead of waiting test runs, and among the runs the one with the
        lowest rank goes first, so the longest tests start early."""
        slots = min(slots, self.jobs)
        with self.lock:
            if run:
                entry = (rank, next(self.tickets))
                heapq.heappush(self.waiting, entry)
            else:
                self.builds_waiting += 1
            while self.free < slots or (run and (self.runs == 0 or self.builds_waiting
                                                 or self.waiting[0] != entry)):
                self.lock.wait()
            self.free -= slots
            if run:
                heapq.heappop(self.waiting)
                self.runs -= 1
            else:
                self.builds_waiting -= 1
            self.lock.notify_all()
        return slots

    def release(self, slots, run=False):
        with self.lock:
            self.free += slots
            self.runs += run
            self.lock.notify_all()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one .dat per test in $BS_BUILD/coverage")
    args = parser.parse_args()

    tests = [t for t in read_tests(ROOT / args.list) if re.search(args.filter, t["name"])]
    known = read_known_failures(ROOT / "doc" / "known_issues.rst")
    BUILD.mkdir(parents=True, exist_ok=True)
    if args.coverage:
        (BUILD / "coverage").mkdir(exist_ok=True)
        for test in tests:
            stale = BUILD / "coverage" / (test["name"] + ".dat")
            if stale.exists():
                stale.unlink()
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    # Builds in order of their earlier compile time, top-level builds first on a first run
    earlier = read_times()
    keys = sorted({(t["flist"], t["top"]) for t in tests if t["flist"] != "cmd"},
                  key=lambda key: (-earlier.get(("build", build_dir(key[0], args.coverage).name),
                                                 1000.0 if key[0].startswith("dv/top/") else 0.0), key))
    # BS_MAX_RUNS caps the simulations running at once on a shared machine
    scheduler = Scheduler(args.jobs, int(os.environ.get("BS_MAX_RUNS", args.jobs)))
    results = {}
    times = {}
    done = {key: threading.Event() for key in keys}
    built = {}
    small = mutant_lists()
    start = time.time()

    def do_build(key):
        slots = scheduler.acquire(BUILD_JOBS)
        began = time.time()
        cpu = 0.0
        try:
            binary, log, cpu = build(key[0], key[1], BUILD_JOBS, args.coverage, key[0] in small)
            built[key] = (binary, log)
        finally:
            scheduler.release(slots)
            times[("build", build_dir(key[0], args.coverage).name)] = (time.time() - began, cpu)
            progress("build", build_dir(key[0], args.coverage).name, time.time() - began, cpu)
            done[key].set()

    def do_test(test):
        key = (test["flist"], test["top"])
        if key in done:
            done[key].wait()
        slots = scheduler.acquire(1, run=True, rank=-earlier.get(("test", test["name"]), guess(test)))
        began = time.time()
        cpu = 0.0
        try:
            binary, log = built.get(key, (None, None))
            ok, reason, cpu = run_one(test, binary, log, args.timeout, instrumented(test["flist"], args.coverage))
            results[test["name"]] = (ok, reason)
        finally:
            scheduler.release(slots, run=True)
            times[("test", test["name"])] = (time.time() - began, cpu)
            progress("test", test["name"], time.time() - began, cpu)

    # Times of finished work as it happens, for a run that is stopped early
    (BUILD / "progress.tsv").write_text("kind\tname\tseconds\tcpu_seconds\n")

    def progress(kind, name, seconds, cpu):
        with scheduler.lock, (BUILD / "progress.tsv").open("a") as handle:
            handle.write(f"{kind}\t{name}\t{seconds:.1f}\t{cpu:.1f}\n")

    # Tests wait on their build inside their own thread, longest first within a build
    order = sorted(tests, key=lambda t: (keys.index((t["flist"], t["top"])) if (t["flist"], t["top"]) in keys
                                         else -1, -earlier.get(("test", t["name"]), 0.0)))
    threads = [threading.Thread(target=do_build, args=(key,)) for key in keys]
    threads += [threading.Thread(target=do_test, args=(test,)) for test in order]
    for thread in threads[:len(keys)]:
        thread.start()
        time.sleep(0.05)
    for thread in threads[len(keys):]:
        thread.start()
    for thread in threads:
        thread.join()

    with (BUILD / "times.tsv").open("w") as handle:
        handle.write("kind\tname\tseconds\tcpu_seconds\n")
        for (kind, name), (seconds, cpu) in sorted(times.items(), key=lambda item: -item[1][0]):
            handle.write(f"{kind}\t{name}\t{seconds:.1f}\t{cpu:.1f}\n")

    passed, failed, known_failed = [], [], []
    lines = []
    for test in tests:
        name = test["name"]
        ok, reason = results.get(name, (False, "runner error"))
        wall, cpu = times.get(("test", name), (0.0, 0.0))
        took = f"  ({wall:.1f} s, {cpu:.1f} s processor)"
        if ok:
            passed.append(name)
            note = " (listed as a known failure)" if name in known else ""
            lines.append(f"PASS   {name}{note}{took}")
        elif name in known:
            known_failed.append(name)
            lines.append(f"KNOWN  {name}: {reason}{took}")
        else:
            failed.append(name)
            lines.append(f"FAIL   {name}: {reason}{took}")

    compile_cpu = sum(cpu for (kind, _), (_, cpu) in times.items() if kind == "build")
    run_cpu = sum(cpu for (kind, _), (_, cpu) in times.items() if kind == "test")
    lines.append(f"{len(keys)} builds, {compile_cpu:.0f} processor seconds of compiles and {run_cpu:.0f} of "
                 f"test runs, {time.time() - start:.0f} s elapsed with {args.jobs} jobs"
                 + (", coverage on" if args.coverage else ""))
    if known_failed:
        lines.append(f"{len(known_failed)} known failures, listed in doc/known_issues.rst: "
                     f"{' '.join(known_failed)}")
    lines.append(f"{len(passed)} passed, {len(failed)} failed")
    print("\n".join(lines))

    # The coverage report merges the files of the tests that passed in this run
    (BUILD / "run.txt").write_text(f"list {args.list} filter {args.filter!r} coverage {args.coverage}\n"
                                   + "\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
