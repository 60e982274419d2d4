#!/bin/sh
# Synthesize hce_disp of one configuration with the stock OpenROAD flow (ASAP7, aclk 500 MHz),
# then time the netlist at the slow corner with OpenSTA (syn/unit_sta.tcl).
# Usage: syn/disp/run.sh datacenter_rot|secure_boot. Output: build/syn_disp/<config>/sta.log.
set -e
cd "$(dirname "$0")/../.."
cfg="$1"
export TMPDIR=/tmp HCE_CONFIG="$cfg"
work="build/syn_disp/$cfg"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/disp/config.mk" synth
LIB_FILES="$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)"
export LIB_FILES
export RESULTS_DIR="$work/results/asap7/hce_disp_$cfg/base"
DESIGN_NAME=hce_disp sta -exit -no_init syn/unit_sta.tcl | tee "$work/sta.log"
# Cell count and area of the synthesized netlist, from the flow's report.
grep -E "cells$|Chip area" "$work/reports/asap7/hce_disp_$cfg/base/synth_stat.txt" | \
  tee -a "$work/sta.log"
