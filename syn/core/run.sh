#!/bin/sh
# Synthesize hce_core with the stock OpenROAD flow (ASAP7, eclk 400 MHz), then time the netlist
# at the slow corner with OpenSTA (syn/core/sta.tcl). Output: build/syn_core/ (sta.log there).
set -e
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/core/config.mk" synth
LIB_DIR="$FLOW_HOME/platforms/asap7/lib/NLDM"
LIB_FILES="$(ls "$LIB_DIR"/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)"
export LIB_FILES
export RESULTS_DIR=build/syn_core/results/asap7/hce_core/base
sta -exit -no_init syn/core/sta.tcl | tee build/syn_core/sta.log
# Cell count and area of the synthesized netlist, from the flow's report.
grep -E "cells$|Chip area" build/syn_core/reports/asap7/hce_core/base/synth_stat.txt | tee -a build/syn_core/sta.log
