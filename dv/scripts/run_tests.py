#!/usr/bin/env python3
"""Build and run the tests listed in dv/tests.txt with Verilator, then print a summary."""
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("BS_BUILD", ROOT / "build" / "tests")).resolve()
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O2", "--Mdir",
]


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
    mdir = BUILD / (Path(flist).stem + "_" + Path(flist).parent.name)
    cmd = ["verilator"] + VERILATOR_FLAGS + [str(mdir), "--top-module", top, "-f", flist,
                                              "-j", str(jobs), "-o", "sim"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    log = mdir.parent / (mdir.name + ".build.log")
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(result.stdout + result.stderr)
    return (mdir / "sim") if result.returncode == 0 else None, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    tests = [t for t in read_tests(ROOT / args.list) if re.search(args.filter, t["name"])]
    known = read_known_failures(ROOT / "doc" / "known_issues.rst")
    binaries = {}
    passed, failed, known_failed, unexpected_pass = [], [], [], []

    for test in tests:
        key = (test["flist"], test["top"])
        if key not in binaries:
            binaries[key] = build(test["flist"], test["top"], args.jobs)
        binary, build_log = binaries[key]
        log = BUILD / (test["name"] + ".log")
        if binary is None:
            ok, reason = False, f"build failed, see {build_log.relative_to(ROOT)}"
        else:
            try:
                result = subprocess.run([str(binary)] + test["args"], cwd=ROOT, capture_output=True,
                                        text=True, timeout=args.timeout)
                output = result.stdout + result.stderr
                ok = result.returncode == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
                reason = "" if ok else f"exit {result.returncode}, see {log.relative_to(ROOT)}"
            except subprocess.TimeoutExpired as err:
                output = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
                ok, reason = False, f"wall-clock time-out after {args.timeout} s"
            log.write_text(output)
        if ok and test["name"] in known:
            unexpected_pass.append(test["name"])
            print(f"PASS   {test['name']} (listed as a known failure)")
            passed.append(test["name"])
        elif ok:
            passed.append(test["name"])
            print(f"PASS   {test['name']}")
        elif test["name"] in known:
            known_failed.append(test["name"])
            print(f"KNOWN  {test['name']}: {reason}")
        else:
            failed.append(test["name"])
            print(f"FAIL   {test['name']}: {reason}")
        sys.stdout.flush()

    if known_failed:
        print(f"{len(known_failed)} known failures, listed in doc/known_issues.rst: {' '.join(known_failed)}")
    if not tests:
        print("no tests selected")
        return 1
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
