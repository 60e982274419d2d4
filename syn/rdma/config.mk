# OpenROAD flow settings: the read DMA (hce_rdma) alone at Datacenter-RoT (128-bit AXI, 16
# outstanding reads, 4 KiB read buffer, 9 clients), ASAP7, aclk 500 MHz. Used by
# syn/rdma/run.sh; every output goes to build/syn_rdma/.
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME      = hce_rdma
export DESIGN_NICKNAME  = hce_rdma
export WORK_HOME        = $(HCE_ROOT)/build/syn_rdma

export VERILOG_FILES    = $(addprefix $(HCE_ROOT)/,$(shell grep -hv '^\#' \
                            $(HCE_ROOT)/rtl/pkg/pkg.f $(HCE_ROOT)/rtl/common/common.f \
                            $(HCE_ROOT)/rtl/rdma/rdma.f)) \
                          $(HCE_ROOT)/rtl/ras/hce_ras_to_pick.sv
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export VERILOG_TOP_PARAMS = DataWidth 128 NumOutstanding 16 BufBytes 4096 NumClients 9
# The read buffer (256 x 139 bits) goes to a RAM macro through the RAM wrapper.
export VERILOG_DEFINES  = -D HCE_ASAP7_MACROS
export SDC_FILE         = $(HCE_ROOT)/syn/rdma/constraint.sdc
export SYNTH_MEMORY_MAX_BITS = 4096

export ADDITIONAL_LEFS  = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
                          $(wildcard $(PLATFORM_DIR)/lef/fakeregfile*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib) \
                          $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)

include $(HCE_ROOT)/syn/asap7.mk
