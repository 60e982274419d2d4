#!/bin/bash
# Lay out one unit of Secure-boot with the stock OpenROAD flow (ASAP7; syn/pnr/config.mk,
# syn/pnr/unit.sdc), from synthesis to the finished layout, then read its sign-off figures:
# the router's violation count and the routed check from the flow's metrics, cells and area
# from its reports, and setup and hold at the slow (WC) and fast (BC) corners on the final
# database with extracted parasitics (syn/pnr/check.tcl). Usage: syn/pnr/run.sh <unit>.
# Output: build/pnr/<unit>/ (flow.log, check.log, and pnr.log with the PNR lines). Exit status
# 1 when the flow fails, a report or figure is missing, a net is unrouted, the router leaves
# a violation, or a setup or hold slack is negative at either corner.
set -euo pipefail
cd "$(dirname "$0")/../.."
unit="$1"
export TMPDIR=/tmp HCE_UNIT="$unit"
work="build/pnr/$unit"
logs="$work/logs/asap7/$unit/base"
reports="$work/reports/asap7/$unit/base"
mkdir -p "$work"

# rtl/top/top.f flattened: one source per line, -f lines expanded, comments dropped.
flat() {
  local a b
  while read -r a b; do
    case "$a" in '' | \#*) ;; -f) flat "$b" ;; *) echo "$a" ;; esac
  done <"$1"
}
HCE_FILES="$(flat rtl/top/top.f | awk '!seen[$0]++' | tr '\n' ' ')"
export HCE_FILES

# The flow resumes from the last finished step of an earlier run of the same unit.
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/pnr/config.mk")
"${flow[@]}" finish >"$work/flow.log" 2>&1 || { tail -20 "$work/flow.log"; exit 1; }
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr/check.tcl" RUN_LOG_NAME_STEM=check \
  >"$work/check.log" 2>&1 || { tail -20 "$work/check.log"; exit 1; }

# Figures from the flow's reports and metrics: synthesized cells and area, final instances,
# design area and utilization after routing, router violations, and the run time as the sum
# of the flow steps' elapsed times (its logs).
out="$work/pnr.log"
grep -E "^PNR " "$work/check.log" >"$out"
python3 - "$unit" "$reports/synth_stat.txt" "$logs" >>"$out" <<'PY'
import glob, json, re, sys
unit, stat, logs = sys.argv[1:]
text = open(stat).read()
cells = re.findall(r"^\s*(\d+)\s+[\d.E+-]*\s*cells$", text, re.M)
area = re.findall(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", text)
if not cells or not area:
    sys.exit(f"no cell count or chip area in {stat}")
print(f"PNR {unit} synth cells {cells[-1]} area {float(area[-1]):.1f} um2")
metrics = {}
for name in sorted(glob.glob(f"{logs}/*.json")):
    try:
        metrics.update(json.load(open(name)))
    except (ValueError, OSError):
        pass
need = {
    "drc": "detailedroute__route__drc_errors",
    "instances": "finish__design__instance__count",
    "stdcell_area": "finish__design__instance__area__stdcell",
    "area": "finish__design__instance__area",
    "util": "finish__design__instance__utilization",
}
missing = [key for key in need.values() if key not in metrics]
if missing:
    sys.exit(f"missing flow metrics: {' '.join(missing)}")
m = {k: metrics[v] for k, v in need.items()}
print(f"PNR {unit} layout instances {m['instances']} stdcell area {m['stdcell_area']:.1f} um2"
      f" area {m['area']:.1f} um2 utilization {100 * m['util']:.1f} %")
print(f"PNR {unit} route drc {m['drc']}")
seconds = 0
for name in glob.glob(f"{logs}/[1-6]_*.log"):
    for hh, mm, ss in re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", open(name).read()):
        seconds += int(hh or 0) * 3600 + int(mm) * 60 + float(ss)
if seconds == 0:
    sys.exit(f"no elapsed times in {logs}")
print(f"PNR {unit} runtime {seconds / 60:.1f} min (flow steps)")
PY
cat "$out"

# Sign-off: both corners' setup and hold lines, no negative slack, every net routed, no
# router violation.
bad=0
for corner in WC BC; do
  for what in setup hold; do
    grep -q "^PNR $unit $corner $what WNS " "$out" || { echo "missing: $corner $what"; bad=1; }
  done
done
grep -q "^PNR $unit nets .* unrouted 0$" "$out" || { echo "unrouted nets or no count"; bad=1; }
grep -q "^PNR $unit route drc 0$" "$out" || { echo "router violations or no count"; bad=1; }
awk '$1 == "PNR" && $5 == "WNS" {
    if ($6 !~ /^-?[0-9.]+$/) { print "no slack figure: " $0; bad = 1 }
    else if ($6 + 0 < 0) { print "negative slack: " $0; bad = 1 }
  }
  END { exit bad }' "$out" || bad=1
exit $bad
