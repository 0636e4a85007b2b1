#!/usr/bin/env python3
"""Run the SymbiYosys files of dv/formal/proofs.txt and report every task with its depth."""
import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("BS_FORMAL_BUILD", ROOT / "build" / "formal")).resolve()


def task_options(sby):
    """Mode and depth of every task, from the [tasks] and [options] sections."""
    section, tasks, options = "", [], {}
    for line in sby.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        header = re.match(r"^\[(\w+)\]$", line)
        if header:
            section = header.group(1)
            continue
        if not line:
            continue
        if section == "tasks":
            tasks.append(line.split()[0].rstrip(":"))
        elif section == "options":
            match = re.match(r"^(?:([\w~ ]+):\s*)?(\w+)\s+(\S+)", line)
            if match:
                names = match.group(1).split() if match.group(1) else [None]
                for name in names:
                    options.setdefault(name, {})[match.group(2)] = match.group(3)
    tasks = tasks or [None]
    result = {}
    for task in tasks:
        merged = dict(options.get(None, {}))
        merged.update(options.get(task, {}))
        for name, values in options.items():
            if name and name.startswith("~") and name[1:] != task:
                merged.update(values)
        result[task] = merged
    return result


def describe(options):
    mode, depth = options.get("mode", "?"), options.get("depth", "20")
    if mode == "bmc":
        return f"bounded proof from reset, depth {depth} cycles"
    if mode == "prove":
        return f"unbounded proof by k-induction, induction depth {depth}"
    if mode == "cover":
        return f"cover, every cover statement reached within {depth} cycles"
    return f"mode {mode}, depth {depth}"


def run_task(sby, task, timeout):
    """One task in its own sby process, so that its processor time is its own."""
    name = sby.stem
    workdir = BUILD / (f"{name}_{task}" if task else name)
    log = workdir.with_suffix(".log")
    # A work folder of its own per task, because tasks of one file given one --prefix
    # share a status database, which two sby processes cannot create at once
    command = ["sby", "-f", "-j", "1", "-d", str(workdir), str(sby)] + ([task] if task else [])
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout,
                                stdin=subprocess.DEVNULL)
        log.write_text(result.stdout + result.stderr)
        timed_out = False
    except subprocess.TimeoutExpired as err:
        output = err.stdout.decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        log.write_text(output)
        timed_out = True
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NOSTATUS"
    if timed_out and status == "NOSTATUS":
        status = "TIMEOUT"
    seconds = processor = ""
    task_log = workdir / "logfile.txt"
    if task_log.exists():
        text = task_log.read_text()
        match = re.findall(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
        seconds = match[-1] if match else ""
        match = re.findall(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
        processor = match[-1] if match else ""
    return f"{name} {task or ''}".strip(), status, seconds, processor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=40 * 60, help="wall-clock seconds per task")
    args = parser.parse_args()
    listing = ROOT / "dv" / "formal" / "proofs.txt"
    files = [ROOT / line.strip() for line in (listing.read_text().splitlines() if listing.exists() else [])
             if line.strip() and not line.startswith("#")]
    if not files:
        print(f"no proofs listed in {listing.relative_to(ROOT)}")
        print("0 passed, 1 failed")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    started = time.time()

    # One sby process per task. sby reports the processor time of all its children, so
    # tasks sharing one process would each be charged for the others.
    tasks = [(sby, task, describe(options)) for sby in files for task, options in task_options(sby).items()]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        rows = list(pool.map(lambda item: run_task(item[0], item[1], args.timeout) + (item[2],), tasks))

    passed = failed = total = 0
    for task, status, task_seconds, task_processor, what in rows:
        ok = status == "PASS"
        passed += ok
        failed += not ok
        total += int(task_processor or 0)
        took = f"{task_seconds} s" if task_seconds else "no time"
        cpu = f"{task_processor} s" if task_processor else "-"
        print(f"{'PASS' if ok else 'FAIL'}   {task:24} {status:8} {took:>8} {cpu:>8} CPU  {what}")
    print(f"formal: {len(tasks)} tasks of {len(files)} files in {time.time() - started:.0f} s "
          f"with {args.jobs} jobs, {total} s of processor time")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
