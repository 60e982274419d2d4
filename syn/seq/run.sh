#!/bin/sh
# Synthesize hce_seq with the stock OpenROAD flow (ASAP7, eclk 400 MHz), then time the netlist
# at the slow corner with OpenSTA (syn/seq/sta.tcl), and count flops per module. Output:
# build/syn_seq/ (sta.log and modules.txt there).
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
# Flops and generic gates per module instance: the same sources read with the hierarchy kept
# and mapped to Yosys's generic cells (the node stack's array stays a memory, as it is a macro
# in the flow). Output: build/syn_seq/modules.txt; the flow's netlist above is flat.
FILES="rtl/pkg/hce_pkg.sv $(grep -v '^#' rtl/common/common.f | tr '\n' ' ')"
FILES="$FILES rtl/core/hce_core_pkg.sv $(grep -v '^#' rtl/seq/seq.f | tr '\n' ' ')"
yosys -q -p "read_slang -I rtl/pkg $FILES --top hce_seq --keep-hierarchy; hierarchy -top hce_seq; \
  proc; opt -fast; memory -nomap; opt_clean; techmap; opt -fast; \
  tee -q -o build/syn_seq/modules_stat.txt stat"
awk '/^=== design hierarchy/ { exit }
     /^=== / { name = $2; order[++n] = name }
     /\$_S?DFF/ { flops[name] += $1 }
     / cells$/ { cells[name] = $1 }
     END { printf "%-60s %8s %8s\n", "module instance (local)", "flops", "cells";
           for (i = 1; i <= n; i++) { m = order[i]; total += flops[m];
             printf "%-60s %8d %8d\n", m, flops[m], cells[m] }
           printf "%-60s %8d\n", "total", total }' build/syn_seq/modules_stat.txt \
  | tee build/syn_seq/modules.txt
