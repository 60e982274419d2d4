# OpenROAD flow settings: the context store (hce_ctx) alone at Datacenter-RoT (4 engines, 64
# slots), ASAP7, eclk 400 MHz. Used by syn/ctx/run.sh; every output goes to build/syn_ctx/.
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME      = hce_ctx
export DESIGN_NICKNAME  = hce_ctx
export WORK_HOME        = $(HCE_ROOT)/build/syn_ctx

export VERILOG_FILES    = $(addprefix $(HCE_ROOT)/,$(shell grep -hv '^\#' \
                            $(HCE_ROOT)/rtl/pkg/pkg.f $(HCE_ROOT)/rtl/common/common.f)) \
                          $(HCE_ROOT)/rtl/core/hce_core_pkg.sv \
                          $(addprefix $(HCE_ROOT)/,$(shell grep -v '^\#' $(HCE_ROOT)/rtl/ctx/ctx.f))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export VERILOG_TOP_PARAMS = NumEng 4 NumCtx 64
# The slot array (4,096 x 72 bits) goes to RAM macros through the RAM wrapper.
export VERILOG_DEFINES  = -D HCE_ASAP7_MACROS
export SDC_FILE         = $(HCE_ROOT)/syn/ctx/constraint.sdc
export SYNTH_MEMORY_MAX_BITS = 4096

export ADDITIONAL_LEFS  = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib)

include $(HCE_ROOT)/syn/asap7.mk
