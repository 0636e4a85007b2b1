#!/usr/bin/env python3
"""Build and run the tests listed in dv/tests.txt with Verilator, then print a summary."""
import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("BS_BUILD", ROOT / "build" / "tests")).resolve()
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O2", "--Mdir",
]
COVERAGE_FLAGS = [
    "--coverage-line", "--coverage-user", "-CFLAGS", "-DVL_USER_FATAL", "dv/coverage/coverage.vlt",
    "dv/coverage/cov_fatal.cpp", "-f", "dv/coverage/cover_points.f",
]
COVERAGE = False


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


def build(flist, top, jobs):
    mdir = BUILD / (Path(flist).stem + "_" + Path(flist).parent.name + ("_cov" if COVERAGE else ""))
    cmd = ["verilator"] + VERILATOR_FLAGS + [str(mdir), "--top-module", top]
    cmd += (COVERAGE_FLAGS if COVERAGE else []) + ["-f", flist, "-j", str(jobs), "-o", "sim"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    log = mdir.parent / (mdir.name + ".build.log")
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(result.stdout + result.stderr)
    return (mdir / "sim") if result.returncode == 0 else None, log


def run_command(test, timeout):
    """A test given as a shell command passes when the command exits 0."""
    log = BUILD / (test["name"] + ".log")
    command = " ".join([test["top"]] + test["args"])
    env = dict(os.environ, BS_BUILD=str(BUILD))
    try:
        result = subprocess.run(["bash", "-c", command], cwd=ROOT, capture_output=True, text=True,
                                timeout=timeout, env=env)
        output = result.stdout + result.stderr
        ok, reason = result.returncode == 0, f"exit {result.returncode}, see {log}"
    except subprocess.TimeoutExpired:
        output, ok, reason = "", False, f"wall-clock time-out after {timeout} s"
    log.write_text(output)
    return ok, "" if ok else reason


def run_one(test, binary, build_log, timeout):
    log = BUILD / (test["name"] + ".log")
    if test["flist"] == "cmd":
        return run_command(test, timeout)
    if binary is None:
        return False, f"build failed, see {build_log}"
    try:
        args = test["args"]
        if COVERAGE:
            args = args + ["+verilator+coverage+file+" + str(BUILD / "coverage" / (test["name"] + ".dat"))]
        result = subprocess.run([str(binary)] + args, cwd=ROOT, capture_output=True,
                                text=True, timeout=timeout)
        output = result.stdout + result.stderr
        ok = result.returncode == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
        reason = "" if ok else f"exit {result.returncode}, see {log}"
    except subprocess.TimeoutExpired as err:
        output = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        ok, reason = False, f"wall-clock time-out after {timeout} s"
    log.write_text(output)
    return ok, reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one .dat per test in $BS_BUILD/coverage")
    args = parser.parse_args()
    global COVERAGE
    COVERAGE = args.coverage

    tests = [t for t in read_tests(ROOT / args.list) if re.search(args.filter, t["name"])]
    known = read_known_failures(ROOT / "doc" / "known_issues.rst")
    BUILD.mkdir(parents=True, exist_ok=True)
    if COVERAGE:
        (BUILD / "coverage").mkdir(exist_ok=True)
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    keys = sorted({(t["flist"], t["top"]) for t in tests if t["flist"] != "cmd"})
    workers = max(1, args.jobs // 2)
    with ThreadPoolExecutor(max_workers=workers) as pool:
        built = dict(zip(keys, pool.map(lambda key: build(key[0], key[1], 2), keys)))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda t: run_one(t, *built.get((t["flist"], t["top"]), (None, None)),
                                                  args.timeout), tests))

    passed, failed, known_failed = [], [], []
    for test, (ok, reason) in zip(tests, results):
        name = test["name"]
        if ok:
            passed.append(name)
            note = " (listed as a known failure)" if name in known else ""
            print(f"PASS   {name}{note}")
        elif name in known:
            known_failed.append(name)
            print(f"KNOWN  {name}: {reason}")
        else:
            failed.append(name)
            print(f"FAIL   {name}: {reason}")

    if known_failed:
        print(f"{len(known_failed)} known failures, listed in doc/known_issues.rst: {' '.join(known_failed)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
