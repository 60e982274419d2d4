# OpenROAD flow settings: one aclk unit alone (the queue manager hce_qmgr, the read DMA
# hce_rdma, the write DMA hce_wdma, the completion writer hce_cpl_writer or the RAS unit
# hce_ras), ASAP7, aclk 500 MHz, with the RAM macros. HCE_UNIT names the module and HCE_CONFIG
# (datacenter_rot or secure_boot) the parameters hce_top passes down; the work folder is
# build/syn_bus/<unit>_<config>/. Used by syn/bus/run.sh (make synth-bus, make synth-ras).
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HCE_CONFIG ?= datacenter_rot
HCE_UNIT ?= hce_qmgr

# Parameters as hce_top sets them (rtl/pkg/hce_pkg.sv, CFG_DATACENTER_ROT / CFG_SECURE_BOOT).
ifeq ($(HCE_CONFIG),datacenter_rot)
HCE_PARAMS_hce_qmgr       := NumQueues 8 DataWidth 128 PrefetchDepth 4 PrefetchReads 1
HCE_PARAMS_hce_rdma       := DataWidth 128 NumOutstanding 16 BufBytes 4096 NumClients 9
HCE_PARAMS_hce_wdma       := DataWidth 128 NumOutstanding 8 NumSources 5
HCE_PARAMS_hce_cpl_writer := PendDepth 8 DataWidth 128
HCE_PARAMS_hce_ras        := NumCores 4 NumEv 20 NumDrop 7 PrefetchCodeW 137 RdbufCodeW 139 \
                             WrbufCodeW 153
else ifeq ($(HCE_CONFIG),secure_boot)
HCE_PARAMS_hce_qmgr       := NumQueues 2 DataWidth 64 PrefetchDepth 4 PrefetchReads 4
HCE_PARAMS_hce_rdma       := DataWidth 64 NumOutstanding 2 BufBytes 512 NumClients 3
HCE_PARAMS_hce_wdma       := DataWidth 64 NumOutstanding 2 NumSources 2
HCE_PARAMS_hce_cpl_writer := PendDepth 4 DataWidth 64
HCE_PARAMS_hce_ras        := NumCores 1 NumEv 14 NumDrop 4 PrefetchCodeW 72 RdbufCodeW 74 \
                             WrbufCodeW 80 LogMacro 1
else
$(error HCE_CONFIG must be datacenter_rot or secure_boot)
endif
ifeq ($(HCE_PARAMS_$(HCE_UNIT)),)
$(error HCE_UNIT must be hce_qmgr, hce_rdma, hce_wdma, hce_cpl_writer or hce_ras)
endif

# Source lists: the package, the common cells, then the unit's folder (the queue manager also
# needs the CSR package and the RAS unit's scrubber, the DMAs the time-out picker).
HCE_SRC_hce_qmgr       := rtl/csr/hce_csr_pkg.sv rtl/ras/hce_ras_scrub.sv \
                          $(shell grep -v '^\#' $(HCE_ROOT)/rtl/qmgr/qmgr.f)
HCE_SRC_hce_rdma       := rtl/ras/hce_ras_to_pick.sv \
                          $(shell grep -v '^\#' $(HCE_ROOT)/rtl/rdma/rdma.f)
HCE_SRC_hce_wdma       := rtl/ras/hce_ras_to_pick.sv \
                          $(shell grep -v '^\#' $(HCE_ROOT)/rtl/wdma/wdma.f)
HCE_SRC_hce_cpl_writer := $(HCE_SRC_hce_wdma)
HCE_SRC_hce_ras        := $(shell grep -v '^\#' $(HCE_ROOT)/rtl/ras/ras.f)

export DESIGN_NAME      = $(HCE_UNIT)
export DESIGN_NICKNAME  = $(HCE_UNIT)_$(HCE_CONFIG)
export WORK_HOME        = $(HCE_ROOT)/build/syn_bus/$(HCE_UNIT)_$(HCE_CONFIG)

export VERILOG_FILES    = $(addprefix $(HCE_ROOT)/,$(shell grep -hv '^\#' \
                            $(HCE_ROOT)/rtl/pkg/pkg.f $(HCE_ROOT)/rtl/common/common.f) \
                            $(HCE_SRC_$(HCE_UNIT)))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export VERILOG_TOP_PARAMS = $(HCE_PARAMS_$(HCE_UNIT))
# Arrays over 4,096 bits go to RAM macros through the RAM wrappers, as in the whole block.
export VERILOG_DEFINES  = -D HCE_ASAP7_MACROS
export SDC_FILE         = $(HCE_ROOT)/syn/bus/constraint.sdc
export SYNTH_MEMORY_MAX_BITS = 4096

export ADDITIONAL_LEFS  = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
                          $(wildcard $(PLATFORM_DIR)/lef/fakeregfile*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib) \
                          $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)

include $(HCE_ROOT)/syn/asap7.mk
