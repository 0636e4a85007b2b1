#!/usr/bin/env python3
"""Check a finished layout run against the sign-off rules and print its figures."""
import json
import re
import sys
from pathlib import Path

work, name = Path(sys.argv[1]), sys.argv[2]
logs = work / "logs" / "asap7" / name / "base"
metrics = {}
for path in sorted(logs.glob("*.json")):
    try:
        metrics.update(json.loads(path.read_text()))
    except ValueError:
        print(f"unreadable metrics file {path}")
        sys.exit(1)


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


def metric(key):
    if key not in metrics:
        print(f"missing metric {key} in {logs}")
        sys.exit(1)
    return metrics[key]


def log_text(stage):
    path = logs / f"{stage}.log"
    if not path.exists():
        print(f"missing log {path}")
        sys.exit(1)
    return path.read_text(errors="replace")


# OpenSTA's worst slack is taken over every corner loaded, so the final report must
# show both corners.
final_log = log_text("6_report")
corners = [c for c in ("WC", "BC") if f"read_liberty -corner {c} " in final_log]

# Worst slack per corner, from syn/corner_slack.tcl at the end of the flow, or run on
# the finished database into 6_corner_slack.log
corner_slack = {}
for stage in ("6_report", "6_corner_slack"):
    path = logs / f"{stage}.log"
    if path.exists():
        for line in path.read_text(errors="replace").split("\n"):
            if line.startswith("Corner slack "):
                _, _, corner, _, setup, _, hold = line.split()
                corner_slack[corner] = (float(setup), float(hold))
for corner in ("WC", "BC"):
    if corner not in corner_slack:
        print(f"no slack of corner {corner} in {logs} (syn/corner_slack.tcl)")
        sys.exit(1)

# The detailed router step stops with an error on any unrouted net, so a clean route
# log followed by a final report means every net is routed.
route_log = log_text("5_2_route")
unrouted = int("unrouted nets" in route_log or "[ERROR" in route_log)

# Run time and peak memory of the flow, from the line that ends every step's log
elapsed = 0.0
peak_kb = 0
for path in sorted(logs.glob("*.log")):
    for line in path.read_text(errors="replace").split("\n"):
        if line.startswith("Elapsed time: ") and "Peak memory: " in line:
            clock = line.split()[2].split("[")[0]
            seconds = 0.0
            for part in clock.split(":"):
                seconds = seconds * 60 + float(part)
            elapsed += seconds
            peak_kb = max(peak_kb, int(line.split("Peak memory: ")[1].split("KB")[0]))
run_time = f"{int(elapsed // 3600)}:{int(elapsed % 3600 // 60):02d} h"
peak_memory = f"{peak_kb / 1024 / 1024:.1f} GB"

mem_json = work / "results" / "asap7" / name / "base" / "mem.json"
if not mem_json.exists():
    print(f"missing {mem_json}")
    sys.exit(1)
for ram in big_rams(mem_json):
    print(f"RAM array outside the wrappers, {ram}")

# The final constraints must still carry the port drive and load of syn/bs.sdc
final_sdc = work / "results" / "asap7" / name / "base" / "6_final.sdc"
if not final_sdc.exists():
    print(f"missing {final_sdc}")
    sys.exit(1)
sdc_text = final_sdc.read_text(errors="replace")
port_model = int("set_driving_cell" in sdc_text) + int("set_load" in sdc_text)



def ports_without_delays(sdc, netlist):
    """Port bits of the finished netlist, but the clock, that lack a minimum or a maximum
    delay in the final constraints, as (port bits, misses)."""
    design = re.search(r"^current_design (\S+)", sdc, re.M).group(1)
    text = netlist.read_text(errors="replace")
    module = re.search(rf"^module {re.escape(design)}\b.*?^endmodule", text, re.M | re.S)
    if not module:
        return 0, 0
    bits = []
    for direction, msb, lsb, port in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;",
            module.group(0), re.M):
        port = port.lstrip("\\")
        if port == "clk":
            continue
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            bits += [(direction, f"{port}[{i}]") for i in range(low, high + 1)]
        else:
            bits.append((direction, port))
    delays = {}
    for line in sdc.split("\n"):
        kind = re.match(r"set_(input|output)_delay ", line)
        found = re.search(r"\[get_ports \{([^}]*)\}\]|\[get_ports (\S+?)\]", line)
        if not kind or not found:
            continue
        bounds = {b for b in ("min", "max") if f" -{b} " in line} or {"min", "max"}
        for port in (found.group(1) or found.group(2)).split():
            delays.setdefault((kind.group(1), port.replace("\\", "")), set()).update(bounds)
    misses = [bit for bit in bits if delays.get(bit) != {"min", "max"}]
    return len(bits), len(misses)


def cut_budget_misses(sdc, name):
    """Cut pins of a matcher RAM or glue run without their budget of syn/cut_budgets.tcl,
    as (pins, misses), or None for any other run."""
    text = (Path(__file__).parent / "cut_budgets.tcl").read_text()
    table = re.search(r"^set ::match_cut_parts \{(.*?)^\}", text, re.M | re.S).group(1)
    parts = {ram: dict(zip(("read", "addr", "write"), map(float, values.split())))
             for ram, values in re.findall(r"(\w+)\s+\{([^}]*)\}", table)}
    period = float(re.search(r"create_clock -name clk -period (\S+)", sdc).group(1))
    design = re.search(r"^current_design (\S+)", sdc, re.M).group(1)
    kinds = {"rd_data": "read", "rd_addr": "addr", "wr_addr": "addr",
             "wr_data": "write", "wr_en": "write", "rd_en": "write"}

    # Every port named in the constraints, and the maximum delays
    ports = set()
    delays = {}
    for line in sdc.split("\n"):
        found = re.search(r"\[get_ports (?:\{([^}]*)\}|(\S+?))\]", line)
        if not found:
            continue
        names = [n.replace("\\", "") for n in (found.group(1) or found.group(2)).split()]
        ports.update(names)
        delay = re.match(r"set_(input|output)_delay (\S+) .*-max ", line)
        if delay:
            for port in names:
                delays[port] = (delay.group(1), float(delay.group(2)))

    # Budget of each cut pin as the direction and maximum delay seen by this run
    cut = {}
    ram_run = re.match(r"bs_match_(\w+)_ram$", name)
    if design == "bs_ram_1r1w_macro":
        if not ram_run or ram_run.group(1) not in parts:
            return 0, 0
        own = parts[ram_run.group(1)]
        for port in ports:
            kind = kinds.get(port.split("[")[0])
            if kind:
                cut[port] = ("output" if kind == "read" else "input",
                             period * (1 - own[kind]))
    elif design == "bs_match" and name == "bs_match_glue":
        for port in ports:
            found = re.search(r"u_(\w+?)_ram\..*u_macro\.(\w+)", port)
            if ".g_macro.u_macro." not in port:
                continue
            if not found or found.group(1) not in parts or found.group(2) not in kinds:
                return 0, 0
            kind = kinds[found.group(2)]
            cut[port] = ("input" if kind == "read" else "output",
                         period * parts[found.group(1)][kind])
    else:
        return None
    misses = [p for p, budget in cut.items()
              if p not in delays or delays[p][0] != budget[0]
              or abs(delays[p][1] - budget[1]) > 0.01]
    return len(cut), len(misses)


final_netlist = work / "results" / "asap7" / name / "base" / "6_final.v"
if not final_netlist.exists():
    print(f"missing {final_netlist}")
    sys.exit(1)
port_delays = ports_without_delays(sdc_text, final_netlist)

cut_budgets = cut_budget_misses(sdc_text, name)
if cut_budgets is not None:
    print(f"matcher cut pins {cut_budgets[0]}, without their budget {cut_budgets[1]}")

checks = [
    ("RAM arrays over 4,096 bits in flops", len(big_rams(mem_json)), lambda v: v == 0),
    ("setup worst slack, WC and BC (ps)", metric("finish__timing__setup__ws"), lambda v: v >= 0),
    ("hold worst slack, WC and BC (ps)", metric("finish__timing__hold__ws"), lambda v: v >= 0),
    ("port drive and load in final SDC", port_model, lambda v: v == 2),
    ("ports without min and max delay", port_delays[1], lambda v: v == 0 and port_delays[0] > 0),
    ("matcher cut pins without their budget", "n/a" if cut_budgets is None else cut_budgets[1],
     lambda v: v == "n/a" or (v == 0 and cut_budgets[0] > 0)),
    ("corners in final timing", " ".join(corners) or "none", lambda v: v == "WC BC"),
    ("setup worst slack, WC (ps)", corner_slack["WC"][0], lambda v: v >= 0),
    ("setup worst slack, BC (ps)", corner_slack["BC"][0], lambda v: v >= 0),
    ("hold worst slack, WC (ps)", corner_slack["WC"][1], lambda v: v >= 0),
    ("hold worst slack, BC (ps)", corner_slack["BC"][1], lambda v: v >= 0),
    ("router DRC violations", metric("detailedroute__route__drc_errors"), lambda v: v == 0),
    ("unrouted nets reported", unrouted, lambda v: v == 0),
    ("standard cells", metric("finish__design__instance__count__stdcell"), lambda v: True),
    ("macros", metric("finish__design__instance__count__macros"), lambda v: True),
    ("core utilization", metric("finish__design__instance__utilization"), lambda v: True),
    ("core area (um^2)", round(metric("floorplan__design__core__area")), lambda v: True),
    ("run time, sum of the steps", run_time, lambda v: True),
    ("peak memory of a step", peak_memory, lambda v: True),
]
ok = True
for label, value, rule in checks:
    good = rule(value)
    ok &= good
    print(f"{label:40s} {value:>12} {'ok' if good else 'FAIL'}")
sys.exit(0 if ok else 1)
