#!/usr/bin/env bash
# Print standard cells and macros per unit, area and the worst setup slack of an ORFS run.
# Usage: syn/synth_report.sh <work-dir> <design-nickname> [top-module]
# Timing comes from the floorplan report, else from the post-synthesis report, which is
# made here with the ORFS synth-report step when it is missing.
set -euo pipefail
work=$(realpath "$1")
name=$2
top=${3:-bs_top}
reports=$work/reports/asap7/$name/base
root=$(cd "$(dirname "$0")/.." && pwd)

for file in "$reports/synth_stat.txt" "$work/results/asap7/$name/base/mem.json"; do
  if [ ! -s "$file" ]; then
    echo "missing $file"
    exit 1
  fi
done
if [ ! -s "$reports/2_floorplan_final.rpt" ] && [ ! -s "$reports/1_Post_synthesis.rpt" ]; then
  make -C "${FLOW_HOME:-/opt/orfs/flow}" DESIGN_CONFIG="$root/syn/config.mk" BS_ROOT="$root" \
    WORK_HOME="$work" BS_TOP="$top" BS_NICKNAME="$name" NUM_CORES=2 synth-report >/dev/null
fi

exec python3 - "$reports" "$top" "$work/results/asap7/$name/base/mem.json" <<'PYTHON'
import json
import re
import sys
from pathlib import Path

reports, top, mem_json = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])


def big_rams(mem_json):
    """Inferred arrays with a write port over 4,096 bits, which must be RAM wrappers."""
    found = []
    for module, body in json.loads(mem_json.read_text())["modules"].items():
        for cell in body.get("cells", {}).values():
            if cell["type"] == "$mem_v2" and int(cell["parameters"]["WR_PORTS"], 2) > 0:
                bits = int(cell["parameters"]["WIDTH"], 2) * int(cell["parameters"]["SIZE"], 2)
                if bits > 4096:
                    found.append(f"{module}: {bits} bits")
    return found


# Local cells and submodules of every module in the Yosys statistics. The area of a cell
# type is taken from its line with the most digits, because large areas are printed
# with three.
local, subs, module, in_subs = {}, {}, None, False
types, unit_area = {}, {}
for line in (reports / "synth_stat.txt").read_text().splitlines():
    head = re.match(r"=== (.+) ===$", line)
    if head:
        module = None if head.group(1) == "design hierarchy" else head.group(1)
        if module:
            local[module], subs[module], types[module] = [0, 0], [], {}
        in_subs = False
        continue
    if module is None:
        continue
    fields = line.split()
    if len(fields) == 3 and fields[1] == "-" and fields[2] == "submodules":
        in_subs = True
    elif in_subs and len(fields) == 3 and fields[1] == "-":
        subs[module].append((int(fields[0]), fields[2]))
    elif len(fields) == 3 and re.fullmatch(r"\d+", fields[0]) and fields[2].endswith("_ASAP7_75t_R"):
        local[module][0] += int(fields[0])
    elif len(fields) == 3 and re.fullmatch(r"\d+", fields[0]) and fields[2].startswith("fake"):
        local[module][1] += int(fields[0])
    elif not fields:
        in_subs = False
    if module and not in_subs and len(fields) == 3 and re.fullmatch(r"\d+", fields[0]) \
            and re.fullmatch(r"[\d.]+(E[+-]\d+)?", fields[1]) \
            and (fields[2].endswith("_ASAP7_75t_R") or fields[2].startswith("fake")):
        count, kind = int(fields[0]), fields[2]
        types[module][kind] = types[module].get(kind, 0) + count
        digits = 0 if "E" in fields[1] else len(fields[1].replace(".", "").lstrip("0"))
        if count and digits >= unit_area.get(kind, (-1, 0))[0]:
            unit_area[kind] = (digits, float(fields[1]) / count)


def total(name):
    cells, macros = local[name]
    for count, sub in subs[name]:
        sub_cells, sub_macros = total(sub)
        cells, macros = cells + count * sub_cells, macros + count * sub_macros
    return cells, macros


def type_counts(name):
    counts = dict(types[name])
    for count, sub in subs[name]:
        for kind, number in type_counts(sub).items():
            counts[kind] = counts.get(kind, 0) + count * number
    return counts


if top not in local:
    print(f"module {top} missing from synth_stat.txt")
    sys.exit(1)
units = [m for m in local if re.search(r"\$" + re.escape(top) + r"\.(g_\w+(\[\d+\])?\.)*u_\w+$", m)]
print(f"{'unit':44s} {'std cells':>10s} {'macros':>7s}")
for name in sorted(units) + [top]:
    cells, macros = total(name)
    print(f"{name.split('$')[-1]:44s} {cells:10d} {macros:7d}")
areas = [0.0, 0.0]
for kind, number in type_counts(top).items():
    areas[kind.startswith("fake")] += number * unit_area[kind][1]
print(f"area after synthesis (um^2)  standard cells {areas[0]:.0f}, macros {areas[1]:.0f}")
platform, name = mem_json.parts[-4], mem_json.parts[-3]
floorplan_json = mem_json.parents[4] / "logs" / platform / name / "base" / "2_1_floorplan.json"
if floorplan_json.exists():
    metrics = json.loads(floorplan_json.read_text())
    print("area after floorplan (um^2)  standard cells {:.0f}, macros {:.0f}, core {:.0f}".format(
        metrics["floorplan__design__instance__area__stdcell"],
        metrics["floorplan__design__instance__area__macros"],
        metrics["floorplan__design__core__area"]))

# Worst setup slack and the path behind it
rpt = reports / "2_floorplan_final.rpt"
if not rpt.exists():
    rpt = reports / "1_Post_synthesis.rpt"
text = rpt.read_text()
slack = re.search(r"worst slack max (\S+)", text)
section = re.search(r"report_checks -path_delay max\n-+\n(.*?)(?:\n=====|\Z)", text, re.S)
if not slack or not section:
    print(f"no setup slack in {rpt}")
    sys.exit(1)
paths = []
for block in section.group(1).split("Startpoint: ")[1:]:
    path_slack = re.search(r"(-?[\d.]+)\s+slack \(", block)
    end = re.search(r"Endpoint: (\S+)", block)
    gates = re.findall(r"^\s+\d+\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+[\d.]+ [v^] \S+ \(\w+\)$",
                       block.split("data arrival time")[0], re.M)
    fanout = max([int(g.split()[0]) for g in gates] or [0])
    if path_slack and end:
        paths.append((float(path_slack.group(1)), block.split()[0], end.group(1), len(gates), fanout))
if not paths:
    print(f"no setup path in {rpt}")
    sys.exit(1)
worst = min(paths)
rams = big_rams(mem_json)
for ram in rams:
    print(f"RAM array outside the wrappers, {ram}")
print(f"worst setup slack (ps)  {float(slack.group(1)):.1f}   from {rpt.name}")
print(f"worst path  {worst[1]} -> {worst[2]}")
print(f"            {worst[3]} cells, largest fanout {worst[4]}, slack {worst[0]:.1f}")
sys.exit(1 if rams else 0)
PYTHON
