# OpenROAD flow settings: the dispatcher (hce_disp) alone, ASAP7, aclk 500 MHz. HCE_CONFIG =
# datacenter_rot or secure_boot selects the parameters hce_top passes down and the work folder
# build/syn_disp/<config>/. Used by syn/disp/run.sh.
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HCE_CONFIG ?= datacenter_rot

ifeq ($(HCE_CONFIG),datacenter_rot)
HCE_DISP_PARAMS := NumCores 4 NumQueues 8 NumKeys 16 NumCtx 64 InStages 1
else ifeq ($(HCE_CONFIG),secure_boot)
HCE_DISP_PARAMS := NumCores 1 NumQueues 2 NumKeys 2 NumCtx 4
else
$(error HCE_CONFIG must be datacenter_rot or secure_boot)
endif

export DESIGN_NAME      = hce_disp
export DESIGN_NICKNAME  = hce_disp_$(HCE_CONFIG)
export WORK_HOME        = $(HCE_ROOT)/build/syn_disp/$(HCE_CONFIG)

export VERILOG_FILES    = $(addprefix $(HCE_ROOT)/,$(shell grep -hv '^\#' \
                            $(HCE_ROOT)/rtl/pkg/pkg.f $(HCE_ROOT)/rtl/common/common.f \
                            $(HCE_ROOT)/rtl/disp/disp.f))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export VERILOG_TOP_PARAMS = $(HCE_DISP_PARAMS)
export SDC_FILE         = $(HCE_ROOT)/syn/disp/constraint.sdc

include $(HCE_ROOT)/syn/asap7.mk
