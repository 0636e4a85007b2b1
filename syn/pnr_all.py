#!/usr/bin/env python3
"""Lay out the runs of syn/pnr_runs.txt side by side and check each one."""
import argparse
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

root = Path(__file__).resolve().parent.parent
parser = argparse.ArgumentParser()
parser.add_argument("runs", nargs="*", help="run names (default: every run)")
parser.add_argument("--jobs", type=int, default=2, help="threads per run")
parser.add_argument("--parallel", type=int, default=0, help="runs at once (default: cores / 2 + 1)")
parser.add_argument("--overbook", type=float, default=0.5,
                    help="share of its peak that a run holds back before it routes")
parser.add_argument("--check-only", action="store_true", help="check finished runs only")
args = parser.parse_args()

# Run list
runs = {}
for line in (root / "syn" / "pnr_runs.txt").read_text().split("\n"):
    if not line.strip() or line.startswith("#"):
        continue
    fields = [f.strip() for f in line.split("|")]
    if len(fields) != 7:
        sys.exit(f"syn/pnr_runs.txt: cannot read line: {line}")
    name, top, params, glue, die, peak, hours = fields
    runs[name] = dict(top=top, params=params, glue=glue, die=die,
                      peak=float(peak), hours=float(hours))
unknown = [r for r in args.runs if r not in runs]
if unknown:
    sys.exit("not in syn/pnr_runs.txt: " + " ".join(unknown))
chosen = args.runs or list(runs)

if args.parallel <= 0:
    args.parallel = (os.cpu_count() or 2) // 2 + 1


def available_gb():
    return int(re.search(r"MemAvailable:\s+(\d+)", Path("/proc/meminfo").read_text()).group(1)) / 1024 / 1024


def command(name):
    run = runs[name]
    cmd = ["make", "--no-print-directory", "pnr-run", f"PNR_TOP={run['top']}",
           f"PNR_PARAMS={run['params']}", f"PNR_NAME={name}", f"PNR_GLUE={run['glue']}",
           f"PNR_JOBS={args.jobs}"]
    if run["die"]:
        side = float(run["die"])
        cmd += [f"DIE_AREA=0 0 {side:g} {side:g}",
                f"CORE_AREA=2.16 2.16 {side - 2.16:.2f} {side - 2.16:.2f}"]
    return cmd


# Longest runs first. Every run reaches its peak in detailed routing, so a run that is
# routing holds back all its growth to that peak, and one that is not yet routing holds
# back OVERBOOK of it, because runs started apart reach their routes apart. The longest
# pending run of which the free memory, less 1 GB and what the running ones hold back,
# covers OVERBOOK of its peak starts next, one every half minute. The machine may have
# no swap, so when less than 1 GB is free the newest run is paused until the free
# memory, less 1 GB, covers its growth, instead of the kernel stopping one of them.
logs = root / "build" / "pnr"
logs.mkdir(parents=True, exist_ok=True)
page_gb = os.sysconf("SC_PAGE_SIZE") / 1024 ** 3
results = {}
running = {}
paused = []


def group_rss_gb(group):
    total = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            total += int(fields[21])
    return total * page_gb


def held_back(name):
    growth = max(0.0, runs[name]["peak"] - group_rss_gb(running[name].pid))
    routing = (logs / name / "logs" / "asap7" / name / "base" / "5_1_grt.log").exists()
    return growth if routing else growth * args.overbook


def stop_all(signum, frame):
    for proc in running.values():
        os.killpg(proc.pid, signal.SIGTERM)
        os.killpg(proc.pid, signal.SIGCONT)
    sys.exit(1)


def note(text):
    print(f"{time.strftime('%H:%M')} {text}", flush=True)


signal.signal(signal.SIGTERM, stop_all)
signal.signal(signal.SIGINT, stop_all)
if not args.check_only:
    pending = sorted(chosen, key=lambda r: -runs[r]["hours"])
    while pending or running:
        for name, proc in list(running.items()):
            if proc.poll() is not None:
                results[name] = proc.returncode
                del running[name]
                if name in paused:
                    paused.remove(name)
                note(f"{'passed' if proc.returncode == 0 else 'FAILED'} {name}")
        active = [r for r in running if r not in paused]
        if len(active) > 1 and available_gb() < 1:
            paused.append(active[-1])
            os.killpg(running[active[-1]].pid, signal.SIGSTOP)
            note(f"paused {active[-1]}, {available_gb():.1f} GB free")
        elif paused:
            name = paused[0]
            growth = max(0.0, runs[name]["peak"] - group_rss_gb(running[name].pid))
            if not active or available_gb() - 1 >= growth:
                paused.pop(0)
                os.killpg(running[name].pid, signal.SIGCONT)
                note(f"resumed {name}")
        fits = []
        if not paused and len(running) < args.parallel:
            room = available_gb() - 1 - sum(held_back(r) for r in running)
            fits = [r for r in pending if not running or room >= runs[r]["peak"] * args.overbook]
        for name in fits[:1]:
            log = open(logs / f"{name}.log", "w")
            running[name] = subprocess.Popen(command(name), cwd=root, stdout=log,
                                             stderr=subprocess.STDOUT, start_new_session=True)
            pending.remove(name)
            note(f"started {name}")
        time.sleep(30)

# Sign-off checks of every chosen run, finished here or before
passed, failed = 0, 0
for name in chosen:
    check = subprocess.run([sys.executable, str(root / "syn" / "pnr_check.py"),
                            str(logs / name), name], cwd=root, capture_output=True, text=True)
    ok = check.returncode == 0 and results.get(name, 0) == 0
    figures = dict(re.findall(r"^(.*?\S)\s{2,}(\S+) ok$", check.stdout, re.M))
    summary = ", ".join(f"{label} {figures[key]}" for label, key in (
        ("setup", "setup worst slack, WC (ps)"), ("/", "setup worst slack, BC (ps)"),
        ("hold", "hold worst slack, WC (ps)"), ("/", "hold worst slack, BC (ps)"),
        ("cells", "standard cells")) if key in figures).replace(", /", " /")
    print(f"{'PASS' if ok else 'FAIL'}   {name:22s} {summary}")
    for line in check.stdout.strip().split("\n"):
        if line and not line.endswith(" ok"):
            print(f"       {line}")
    if ok:
        passed += 1
    else:
        failed += 1
        print(f"       see build/pnr/{name}.log")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
