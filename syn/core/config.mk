# OpenROAD flow settings: unified hash core (hce_core) alone, ASAP7, eclk 400 MHz.
# Used by syn/core/run.sh; every output goes to build/syn_core/.
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM         = asap7
export DESIGN_NAME      = hce_core
export DESIGN_NICKNAME  = hce_core
export WORK_HOME        = $(HCE_ROOT)/build/syn_core

export VERILOG_FILES    = $(HCE_ROOT)/rtl/pkg/hce_pkg.sv \
                          $(addprefix $(HCE_ROOT)/,$(shell grep -v '^\#' $(HCE_ROOT)/rtl/core/core.f))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export SDC_FILE         = $(HCE_ROOT)/syn/core/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export ADDER_MAP_FILE   =
# The only memory Yosys infers is the read-only constant ROM (168 x 64 bits, 256 x 64 after
# address decode); it has no write port and is mapped to logic, not to a RAM macro.
export SYNTH_MEMORY_MAX_BITS = 16384

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
