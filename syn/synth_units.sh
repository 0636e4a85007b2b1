#!/usr/bin/env bash
# Synthesize every distinct unit of the full-size build on its own, time each after the
# first floorplan step, and add them up by the number of instances in bs_top. Macro
# placement and the power grid are left out, because they add nothing to the timing.
# Usage: syn/synth_units.sh [unit ...]   (results in build/synth/<unit>)
set -uo pipefail
root=$PWD
work=$root/build/synth
mkdir -p "$work"

# Unit and its instance count in the full-size build
count() {
  case $1 in
    bs_iig | bs_msr | bs_adm) echo 4 ;;
    bs_engine) echo 3 ;;
    *) echo 1 ;;
  esac
}
units=${*:-bs_wr bs_regs bs_sched bs_match bs_sri bs_nms bs_adm bs_iig bs_det bs_engine bs_msr}

status=0
for unit in $units; do
  echo "synthesizing $unit"
  if ! BS_SIZE=full BS_WORK=$work syn/unit.sh "$unit" "$work/$unit/results/asap7/$unit/base/2_1_floorplan.odb" \
    > "$work/$unit.log" 2>&1; then
    echo "FAILED $unit, see $work/$unit.log"
    status=1
  fi
  syn/synth_report.sh "$work/$unit" "$unit" "$unit" > "$work/$unit.rpt" 2>&1 || status=1
  echo "$unit $(count "$unit")" >> "$work/units.txt.new"
done
touch "$work/units.txt"
cat "$work/units.txt.new" "$work/units.txt" | sort -u -k1,1 > "$work/units.txt.all"
mv "$work/units.txt.all" "$work/units.txt"
rm -f "$work/units.txt.new"

# Totals by instance count
python3 - "$work" <<'PYTHON' || status=1
import re
import sys
from pathlib import Path

work = Path(sys.argv[1])
print(f"{'unit':12s} {'count':>5s} {'std cells':>10s} {'macros':>7s} {'WNS (ps)':>9s}")
cells_total, macros_total, missing, late = 0, 0, [], []
for line in (work / "units.txt").read_text().split("\n"):
    if not line.strip():
        continue
    unit, count = line.split()[0], int(line.split()[1])
    report = (work / f"{unit}.rpt").read_text() if (work / f"{unit}.rpt").exists() else ""
    size = re.search(rf"^{unit}\s+(\d+)\s+(\d+)$", report, re.M)
    slack = re.search(r"worst setup slack \(ps\)\s+(\S+)", report)
    if not size or not slack:
        print(f"{unit:12s} {count:5d} {'none':>10s} {'none':>7s} {'none':>9s}")
        missing.append(unit)
        continue
    cells, macros = int(size.group(1)), int(size.group(2))
    if float(slack.group(1)) < 0:
        late.append(unit)
    cells_total += count * cells
    macros_total += count * macros
    print(f"{unit:12s} {count:5d} {cells:10d} {macros:7d} {float(slack.group(1)):9.1f}")
print(f"{'total':12s} {'':5s} {cells_total:10d} {macros_total:7d}")
if missing:
    print("no result for " + " ".join(missing))
if late:
    print("negative setup slack in " + " ".join(late))
if missing or late:
    sys.exit(1)
PYTHON
exit $status
