#!/bin/sh
# Synthesize hce_core with the stock OpenROAD flow (ASAP7, eclk 400 MHz), then time the netlist
# at the slow corner with OpenSTA (syn/core/sta.tcl). Output: build/syn_core/ (sta.log there).
cd "$(dirname "$0")/../.." && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/core/config.mk" synth && RESULTS_DIR=build/syn_core/results/asap7/hce_core/base OBJECTS_DIR=build/syn_core/objects/asap7/hce_core/base openroad -exit -no_init syn/core/sta.tcl | tee build/syn_core/sta.log
