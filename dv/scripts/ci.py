#!/usr/bin/env python3
"""Run the CI targets, keep each one's output in build/ci, and print one closing count."""
import argparse
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LOGS = ROOT / "build" / "ci"
TARGETS = ["lint", "elab", "test", "coverage", "formal", "mutants"]
COUNT = re.compile(r"^(\d+) passed, (\d+) failed$")

# Lines of each target's output that the CI log repeats; the whole output is in build/ci
ECHO = {
    "test": re.compile(r"^(FAIL|KNOWN|ERROR|\d+ builds|\d+ known)"),
    "formal": re.compile(r"^(PASS|FAIL|ERROR|formal:)"),
    "coverage": re.compile(r"^(Coverage of|not instrumented|unit |[a-z]+ +\d+/|total |not measured|user cover|test plan|"
                           r"  (reached|MISSED)|units below|ERROR|WARNING|coverage:)"),
    "mutants": re.compile(r"^(mutant|survivors|ERROR)"),
}

sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from run_tests import read_known_failures  # noqa: E402

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def run_target(target, jobs, deadline, results):
    """Run one make target. Its own closing count is taken when the target printed one;
    a target that printed none, crashed or ran out of time counts as one failure."""
    log = LOGS / f"{target}.log"
    began = time.time()
    timeout = max(1.0, deadline - began)
    say(f"{target:8} | started with {jobs} jobs")
    with log.open("w") as handle:
        # coverage reports on the test target's run and never starts a second one
        extra = ["COVERAGE_ARGS=--no-run"] if target == "coverage" else []
        process = subprocess.Popen(["make", "--no-print-directory", target, f"JOBS={jobs}"] + extra, cwd=ROOT,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        timer = threading.Timer(timeout, lambda: os.killpg(process.pid, 9))
        timer.start()
        count = None
        for line in process.stdout:
            handle.write(line)
            handle.flush()
            text = line.rstrip("\n")
            match = COUNT.match(text)
            if match:
                count = (int(match.group(1)), int(match.group(2)))
            if match or ECHO.get(target, ECHO["test"]).match(text):
                say(f"{target:8} | {text}")
        process.wait()
        timer.cancel()
    seconds = time.time() - began
    timed_out = time.time() >= deadline
    if count is None or timed_out or (process.returncode != 0 and count[1] == 0):
        reason = (f"stopped at the end of the run's budget after {seconds:.0f} s" if timed_out else
                  f"exit {process.returncode} without a count" if count is None else
                  f"exit {process.returncode} with no failure counted")
        count = (count[0] if count else 0, (count[1] if count else 0) + 1)
        say(f"{target:8} | could not run to the end: {reason}, see {log.relative_to(ROOT)}")
    results[target] = {"passed": count[0], "failed": count[1], "seconds": seconds,
                       "rc": process.returncode, "ran": not timed_out}
    say(f"{target:8} | finished in {seconds / 60:.1f} min: {count[0]} passed, {count[1]} failed "
        f"(exit {process.returncode})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--budget", type=int, default=110 * 60,
                        help="wall-clock seconds for the whole run; a target still running then fails")
    parser.add_argument("targets", nargs="*", default=TARGETS)
    args = parser.parse_args()
    LOGS.mkdir(parents=True, exist_ok=True)
    known = read_known_failures(ROOT / "doc" / "known_issues.rst")
    results = {}
    began = time.time()
    deadline = began + args.budget

    # lint, elab and formal are single-threaded runs (one solver process per proof task) and
    # go alongside the tests, which take every slot: on two cores the tests lose a share of
    # one core while the proofs run, and no slot idles when the proofs are done. Once the
    # tests are done, coverage reports on their coverage files on one core while mutants
    # take every slot and reuse the objects of their builds.
    wanted = [t for t in TARGETS if t in args.targets]
    side = [t for t in ("lint", "elab", "formal") if t in wanted]
    threads = []
    if side:
        def side_chain():
            for target in side:
                run_target(target, 1 if target != "formal" else max(1, args.jobs // 2), deadline, results)
        threads.append(threading.Thread(target=side_chain))
    if "test" in wanted:
        threads.append(threading.Thread(target=run_target, args=("test", args.jobs, deadline, results)))
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    threads = [threading.Thread(target=run_target, args=(target, 1 if target == "coverage" else args.jobs,
                                                         deadline, results))
               for target in ("coverage", "mutants") if target in wanted]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    say("")
    say(f"{'target':10} {'passed':>7} {'failed':>7} {'minutes':>8}  result")
    passed = failed = listed = 0
    blocking = []
    for target in wanted:
        result = results[target]
        if result["failed"] == 0 and result["rc"] == 0:
            verdict = "pass"
        elif target in known and result["ran"]:
            verdict = "known failure, listed in doc/known_issues.rst"
        else:
            verdict = "FAIL"
            blocking.append(target)
        say(f"{target:10} {result['passed']:7} {result['failed']:7} {result['seconds'] / 60:8.1f}  {verdict}")
        passed += result["passed"]
        if verdict.startswith("known"):
            listed += result["failed"]
        else:
            failed += result["failed"]
    say(f"{len(wanted)} targets in {(time.time() - began) / 60:.1f} min with {args.jobs} jobs; "
        + (f"failing: {' '.join(blocking)}" if blocking else "no failure outside the known issues"))
    if listed:
        say(f"{listed} failures of targets listed in doc/known_issues.rst are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
