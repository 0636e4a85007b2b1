#!/usr/bin/env python3
"""Check a finished layout run against the sign-off rules and print its figures."""
import json
import re
import sys
from pathlib import Path

work, name = Path(sys.argv[1]), sys.argv[2]
metrics = {}
for path in sorted((work / "logs" / "asap7" / name / "base").glob("*.json")):
    try:
        metrics.update(json.loads(path.read_text()))
    except ValueError:
        print(f"unreadable metrics file {path}")
        sys.exit(1)


def pick(pattern):
    keys = [k for k in metrics if re.fullmatch(pattern, k)]
    if not keys:
        print(f"missing metric {pattern}")
        sys.exit(1)
    return metrics[sorted(keys)[-1]]


checks = [
    ("setup worst slack, all corners (ps)", pick(r"finish__timing__setup__ws"), lambda v: v >= 0),
    ("hold worst slack, all corners (ps)", pick(r"finish__timing__hold__ws"), lambda v: v >= 0),
    ("router DRC violations", pick(r"detailedroute__route__drc_errors"), lambda v: v == 0),
    ("unrouted nets", pick(r"detailedroute__route__net__unrouted|finish__route__net__unrouted"), lambda v: v == 0),
    ("standard cells", pick(r"finish__design__instance__count__stdcell"), lambda v: True),
    ("macros", pick(r"finish__design__instance__count__macros"), lambda v: True),
]
ok = True
for label, value, rule in checks:
    good = rule(value)
    ok &= good
    print(f"{label:40s} {value:>12} {'ok' if good else 'FAIL'}")
sys.exit(0 if ok else 1)
