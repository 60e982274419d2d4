#!/bin/bash
# Synthesize one engine-side unit with the stock OpenROAD flow (ASAP7, eclk 400 MHz,
# syn/eng/config.mk), then time the netlist at the slow corner with OpenSTA (syn/unit_wns.tcl).
# Usage: syn/eng/run.sh hce_pad|hce_pad_sess|hce_squeeze. Output: build/syn_eng/<unit>/sta.log.
# Exit status 1 when the flow fails, a report line is missing or the setup or hold slack is
# negative.
set -euo pipefail
cd "$(dirname "$0")/../.."
unit="$1"
tag="$unit"
export TMPDIR=/tmp HCE_UNIT="$unit" HCE_TAG="$tag"
work="build/syn_eng/$tag"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/eng/config.mk" synth
LIB_FILES="$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)"
export LIB_FILES RESULTS_DIR="$work/results/asap7/$tag/base"
HCE_PREFIX=ENG sta -exit -no_init syn/unit_wns.tcl >"$work/sta.log" 2>&1 \
  || { tail "$work/sta.log"; exit 1; }
# Cell count and area of the synthesized netlist, from the flow's report.
stat="$work/reports/asap7/$tag/base/synth_stat.txt"
grep -E "cells$|Chip area" "$stat" | sed "s/^/ENG $tag /" >>"$work/sta.log"
grep -E "^ENG " "$work/sta.log"
for what in "setup WNS" "hold WNS" "reg2reg WNS" "flops" "cells" "Chip area"; do
  grep -q "^ENG $tag .*$what" "$work/sta.log" || { echo "missing: $what"; exit 1; }
done
awk -v tag="$tag" '$1 == "ENG" && $2 == tag && $4 == "WNS" {
    if ($5 !~ /^-?[0-9.]+$/) { print "no slack figure: " $0; bad = 1 }
    else if ($5 + 0 < 0) { print "negative slack: " $0; bad = 1 }
  }
  END { exit bad }' "$work/sta.log"
