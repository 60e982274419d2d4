#!/bin/sh
# Synthesize hce_ctx (Datacenter-RoT) with the stock OpenROAD flow (ASAP7, eclk 400 MHz), then
# time the netlist at the slow corner with OpenSTA (syn/ctx/sta.tcl). Output: build/syn_ctx/
# (sta.log there).
set -e
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/ctx/config.mk" synth
PLAT="$FLOW_HOME/platforms/asap7"
LIB_FILES="$(ls "$PLAT"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* "$PLAT"/lib/NLDM/fakeram*.lib)"
export LIB_FILES
export RESULTS_DIR=build/syn_ctx/results/asap7/hce_ctx/base
sta -exit -no_init syn/ctx/sta.tcl | tee build/syn_ctx/sta.log
# Cell count and area of the synthesized netlist, from the flow's report.
grep -E "cells$|Chip area" build/syn_ctx/reports/asap7/hce_ctx/base/synth_stat.txt | \
  tee -a build/syn_ctx/sta.log
