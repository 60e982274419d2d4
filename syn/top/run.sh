#!/bin/bash
# Synthesize the whole block (hce_top) of one configuration with the stock OpenROAD flow
# (ASAP7, syn/top/config.mk, syn/top/hce_top.sdc), then time the netlist with OpenSTA at the
# slow corner (syn/top/sta.tcl). Usage: syn/top/run.sh datacenter_rot|secure_boot.
# Output: build/syn_top/<config>/ (sta.log there). Exit status 1 when the flow fails, a line or
# section of the report is missing, or a setup or hold slack on data pins is negative.
set -euo pipefail
cd "$(dirname "$0")/../.."
cfg="$1"
export TMPDIR=/tmp HCE_CONFIG="$cfg"
work="build/syn_top/$cfg"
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

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/top/config.mk" synth

results="$work/results/asap7/hce_top_$cfg/base"
reports="$work/reports/asap7/hce_top_$cfg/base"

# Every inferred memory over 4,096 bits must be a read-only table (the core's constant ROM):
# a RAM that large is a macro behind the RAM wrappers, never flops.
python3 - "$results/mem.json" <<'PY'
import json, sys
bad = []
for mod in json.load(open(sys.argv[1]))["modules"].values():
    for name, cell in mod["cells"].items():
        if cell["type"].startswith("$mem"):
            bits = int(cell["parameters"]["SIZE"], 2) * int(cell["parameters"]["WIDTH"], 2)
            if bits > 4096 and "proc_rom" not in name:
                bad.append(f"{name}: {bits} bits")
print("MEMORIES over 4096 bits outside the macros:", len(bad))
if bad:
    sys.exit("\n".join(bad))
PY
LIB_FILES="$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* \
  "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake{ram,regfile}*.lib)"
export LIB_FILES RESULTS_DIR="$results" HCE_CONFIG="$cfg"
sta -exit -no_init syn/top/sta.tcl >"$work/sta.log" 2>&1 || { tail "$work/sta.log"; exit 1; }
grep -E "^(TIMING|HOLD|RECOVERY|CDC|MACROS|UNIT) " "$work/sta.log"
grep -E "Chip area|cells$" "$reports/synth_stat.txt" | tail -2
# A report without both clocks' setup and hold lines, the three crossing lines or the unit
# table is a failed run, and so is negative setup or hold slack on data pins (the RECOVERY
# lines are apart: the reset tree is buffered by the layout flow, doc/integration.rst).
for clk in aclk eclk; do
  for what in TIMING HOLD; do
    grep -q "^$what $cfg $clk WNS " "$work/sta.log" || { echo "missing $what $clk"; exit 1; }
  done
done
for what in synchronizer fifo_storage hold_register; do
  grep -q "^CDC $cfg $what worst slack " "$work/sta.log" || { echo "missing CDC $what"; exit 1; }
done
grep -q "^UNIT " "$work/sta.log" || { echo "missing unit table"; exit 1; }
awk -v cfg="$cfg" '($1 == "TIMING" || $1 == "HOLD") && $2 == cfg {
    if ($5 !~ /^-?[0-9]+$/) { print "no slack figure: " $0; bad = 1 }
    else if ($5 + 0 < 0) { print "negative slack: " $0; bad = 1 }
  }
  $1 == "CDC" && $2 == cfg && ($6 !~ /^-?[0-9]+$/ || $6 + 0 < 0) {
    print "crossing path failing or not timed: " $0; bad = 1
  }
  END { exit bad }' "$work/sta.log" || exit 1
