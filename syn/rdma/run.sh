#!/bin/sh
# Synthesize hce_rdma (Datacenter-RoT) with the stock OpenROAD flow (ASAP7, aclk 500 MHz), then
# time the netlist at the slow corner with OpenSTA (syn/unit_sta.tcl). Output: build/syn_rdma/
# (sta.log there). Fails on a missing slack report or a negative setup slack.
set -e
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
work=build/syn_rdma
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/rdma/config.mk" synth
PLAT="$FLOW_HOME/platforms/asap7"
LIB_FILES="$(ls "$PLAT"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* "$PLAT"/lib/NLDM/fakeram*.lib \
  "$PLAT"/lib/NLDM/fakeregfile*.lib)"
export LIB_FILES
export RESULTS_DIR=$work/results/asap7/hce_rdma/base
DESIGN_NAME=hce_rdma sta -exit -no_init syn/unit_sta.tcl | tee $work/sta.log
# Cell count, flop count and area of the synthesized netlist, from the flow's report.
stat=$work/reports/asap7/hce_rdma/base/synth_stat.txt
grep -E "cells$|Chip area" "$stat" | tee -a $work/sta.log
awk '/DFF/ { n += $1 } END { print "flops " n }' "$stat" | tee -a $work/sta.log
grep -q "slack (MET)" $work/sta.log || { echo "syn/rdma: no setup slack reported"; exit 1; }
if grep -q "slack (VIOLATED)" $work/sta.log; then
  echo "syn/rdma: negative slack"
  exit 1
fi
