#!/bin/sh
# Synthesize hce_seq with the stock OpenROAD flow (ASAP7, eclk 400 MHz), then time the netlist
# at the slow corner with OpenSTA (syn/seq/sta.tcl). Output: build/syn_seq/ (sta.log there).
set -e
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/seq/config.mk" synth
LIB_DIR="$FLOW_HOME/platforms/asap7/lib/NLDM"
LIB_FILES="$(ls "$LIB_DIR"/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) $(ls "$LIB_DIR"/fakeram*.lib)"
export LIB_FILES
export RESULTS_DIR=build/syn_seq/results/asap7/hce_seq/base
sta -exit -no_init syn/seq/sta.tcl | tee build/syn_seq/sta.log
grep -E "cells$|Chip area" build/syn_seq/reports/asap7/hce_seq/base/synth_stat.txt | tee -a build/syn_seq/sta.log
