# OpenROAD flow settings: the whole block (hce_top), ASAP7, aclk 500 MHz, eclk 400 MHz.
# One file for both shipped configurations: HCE_CONFIG = datacenter_rot or secure_boot selects
# hce_top's Config parameter and the work folder build/syn_top/<config>/. Used by syn/top/run.sh,
# which also sets HCE_FILES (rtl/top/top.f flattened, repository-relative paths).
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HCE_CONFIG ?= datacenter_rot

ifeq ($(HCE_CONFIG),datacenter_rot)
HCE_CONFIG_PARAM := hce_pkg::CONFIG_DATACENTER_ROT
else ifeq ($(HCE_CONFIG),secure_boot)
HCE_CONFIG_PARAM := hce_pkg::CONFIG_SECURE_BOOT
else
$(error HCE_CONFIG must be datacenter_rot or secure_boot)
endif

export DESIGN_NAME      = hce_top
export DESIGN_NICKNAME  = hce_top_$(HCE_CONFIG)
export WORK_HOME        = $(HCE_ROOT)/build/syn_top/$(HCE_CONFIG)

export VERILOG_FILES    = $(addprefix $(HCE_ROOT)/,$(HCE_FILES))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export VERILOG_TOP_PARAMS = Config $(HCE_CONFIG_PARAM)
# Every array over 4,096 bits goes to a RAM macro through the RAM wrappers (rtl/common).
export VERILOG_DEFINES  = -D HCE_ASAP7_MACROS
export SDC_FILE         = $(HCE_ROOT)/syn/top/hce_top.sdc
# The mapper's delay target (abc -D): aclk's period, the shorter clock. The flow would take
# it from the SDC's first period, which this SDC sets through a Tcl variable that the flow's
# text lookup cannot read (ABC then maps with no delay target).
export ABC_CLOCK_PERIOD_IN_PS = 2000

# The flow refuses an inferred memory larger than this. The only inferred memory over 4,096
# bits is the core's read-only constant ROM (256 x 64 bits after address decode), which maps
# to logic; every RAM over 4,096 bits is a macro behind the RAM wrappers (run.sh checks the
# flow's memory report for any other).
export SYNTH_MEMORY_MAX_BITS = 16384

export ADDITIONAL_LEFS  = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
                          $(wildcard $(PLATFORM_DIR)/lef/fakeregfile*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib) \
                          $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)

include $(HCE_ROOT)/syn/asap7.mk
