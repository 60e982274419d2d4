# OpenROAD flow settings: the chain and tree sequencer of one core (hce_seq) alone, ASAP7,
# eclk 400 MHz. Used by syn/seq/run.sh; every output goes to build/syn_seq/.
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME      = hce_seq
export DESIGN_NICKNAME  = hce_seq
export WORK_HOME        = $(HCE_ROOT)/build/syn_seq

export VERILOG_FILES    = $(HCE_ROOT)/rtl/pkg/hce_pkg.sv \
                          $(addprefix $(HCE_ROOT)/,$(shell grep -v '^\#' $(HCE_ROOT)/rtl/common/common.f)) \
                          $(HCE_ROOT)/rtl/core/hce_core_pkg.sv \
                          $(addprefix $(HCE_ROOT)/,$(shell grep -v '^\#' $(HCE_ROOT)/rtl/seq/seq.f))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
# The node stack (64 x 72 bits) goes to RAM macros through the RAM wrapper, as in the block.
export VERILOG_DEFINES  = -D HCE_ASAP7_MACROS
export SDC_FILE         = $(HCE_ROOT)/syn/seq/constraint.sdc

export ADDITIONAL_LEFS  = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib)

include $(HCE_ROOT)/syn/asap7.mk
