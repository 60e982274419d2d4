#!/bin/bash
# Synthesize one aclk unit of one configuration with the stock OpenROAD flow (ASAP7,
# aclk 500 MHz, syn/bus/config.mk), then time the netlist at the slow corner with OpenSTA
# (syn/unit_wns.tcl). Usage: syn/bus/run.sh hce_qmgr|hce_rdma|hce_wdma|hce_cpl_writer|hce_ras
# datacenter_rot|secure_boot. Output: build/syn_bus/<unit>_<config>/sta.log. Exit status 1
# when the flow fails, a report line is missing or the setup or hold slack is negative.
set -euo pipefail
cd "$(dirname "$0")/../.."
unit="$1"
cfg="$2"
tag="${unit}_$cfg"
export TMPDIR=/tmp HCE_CONFIG="$cfg" HCE_UNIT="$unit" HCE_TAG="$tag"
work="build/syn_bus/$tag"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/bus/config.mk" synth
LIB_FILES="$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* \
  "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake{ram,regfile}*.lib)"
export LIB_FILES RESULTS_DIR="$work/results/asap7/$tag/base"
HCE_PREFIX=BUS sta -exit -no_init syn/unit_wns.tcl >"$work/sta.log" 2>&1 \
  || { tail "$work/sta.log"; exit 1; }
# Cell count and area of the synthesized netlist, from the flow's report.
stat="$work/reports/asap7/$tag/base/synth_stat.txt"
grep -E "cells$|Chip area" "$stat" | sed "s/^/BUS $tag /" >>"$work/sta.log"
grep -E "^BUS " "$work/sta.log"
for what in "setup WNS" "hold WNS" "reg2reg WNS" "flops" "cells" "Chip area"; do
  grep -q "^BUS $tag .*$what" "$work/sta.log" || { echo "missing: $what"; exit 1; }
done
awk -v tag="$tag" '$1 == "BUS" && $2 == tag && $4 == "WNS" {
    if ($5 !~ /^-?[0-9.]+$/) { print "no slack figure: " $0; bad = 1 }
    else if ($5 + 0 < 0) { print "negative slack: " $0; bad = 1 }
  }
  END { exit bad }' "$work/sta.log"
