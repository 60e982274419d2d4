# OpenROAD flow settings: one engine-side unit alone (the framing unit hce_pad, the session
# unit hce_pad_sess or the squeeze unit hce_squeeze), ASAP7, eclk 400 MHz. HCE_UNIT names the
# module; the engine sets the same parameters in both configurations (their defaults). The
# work folder is build/syn_eng/<unit>/. Used by syn/eng/run.sh (make synth-eng).
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HCE_UNIT ?= hce_pad

ifeq ($(filter $(HCE_UNIT),hce_pad hce_pad_sess hce_squeeze),)
$(error HCE_UNIT must be hce_pad, hce_pad_sess or hce_squeeze)
endif

export DESIGN_NAME      = $(HCE_UNIT)
export DESIGN_NICKNAME  = $(HCE_UNIT)
export WORK_HOME        = $(HCE_ROOT)/build/syn_eng/$(HCE_UNIT)

# The package, the common cells, the core's packages (state and command types), then the
# framing and squeeze units.
export VERILOG_FILES    = $(addprefix $(HCE_ROOT)/,$(shell grep -hv '^\#' \
                            $(HCE_ROOT)/rtl/pkg/pkg.f $(HCE_ROOT)/rtl/common/common.f) \
                            rtl/core/hce_core_pkg.sv \
                            $(shell grep -hv '^\#' $(HCE_ROOT)/rtl/pad/pad.f \
                              $(HCE_ROOT)/rtl/squeeze/squeeze.f))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export SDC_FILE         = $(HCE_ROOT)/syn/eng/constraint.sdc

include $(HCE_ROOT)/syn/asap7.mk
