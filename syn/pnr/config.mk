# OpenROAD flow settings for `make pnr`: one unit of Secure-boot, the smallest shipped
# configuration, from RTL to a routed layout (ASAP7). Secure-boot is about 490,000 cells flat,
# past the 40,000 cells a whole-block layout may have, so it is laid out unit by unit, each
# distinct unit once (Secure-boot has one core, so one engine, bridge, spill unit and RAS
# crossing; the RAM error crossing has three parameter sets, so three units).
# HCE_UNIT names the unit; syn/pnr/run.sh sets it and HCE_FILES (rtl/top/top.f flattened: the
# top module of the run is the unit's module, the other files are read and left unused).
# Work folder: build/pnr/<unit>/.
HCE_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
HCE_UNIT ?= hce_cpl_writer

# Per unit: the module, its clock (aclk 500 MHz, eclk 400 MHz, or both for the units that hold
# a crossing; syn/pnr/unit.sdc), and the parameters hce_top and hce_engine pass to it at
# Secure-boot (rtl/pkg/hce_pkg.sv, CFG_SECURE_BOOT; rtl/top/hce_top.sv).
HCE_MOD_$(HCE_UNIT) := $(HCE_UNIT)
HCE_CLK_hce_csr            := aclk
HCE_PAR_hce_csr            := NumQueues 2 NumCores 1 NumCtx 4 NumKeys 2 DataWidth 64 \
                              RdOutstanding 2 WrOutstanding 2 TreeStackDepth 64 AddrWidth 12
HCE_CLK_hce_qmgr           := aclk
HCE_PAR_hce_qmgr           := NumQueues 2 DataWidth 64 PrefetchDepth 4 PrefetchReads 4
HCE_CLK_hce_rdma           := aclk
HCE_PAR_hce_rdma           := DataWidth 64 NumOutstanding 2 BufBytes 512 NumClients 3
HCE_CLK_hce_wdma           := aclk
HCE_PAR_hce_wdma           := DataWidth 64 NumOutstanding 2 NumSources 2
HCE_CLK_hce_cpl_writer     := aclk
HCE_PAR_hce_cpl_writer     := PendDepth 4 DataWidth 64
HCE_CLK_hce_disp           := aclk
HCE_PAR_hce_disp           := NumCores 1 NumQueues 2 NumKeys 2 NumCtx 4 MaxJobs 2 \
                              PairWaitCycles 64 PairWaitFetchCycles 320 LaneJobs 1 InStages 0
HCE_CLK_hce_ras            := aclk
HCE_PAR_hce_ras            := NumCores 1 NumEv 14 PrefetchCodeW 72 RdbufCodeW 74 \
                              WrbufCodeW 80 LogMacro 1
HCE_CLK_hce_pad_sess       := eclk
HCE_PAR_hce_pad_sess       :=
HCE_CLK_hce_pad            := eclk
HCE_PAR_hce_pad            := LaneJobs 1
HCE_CLK_hce_core           := eclk
HCE_PAR_hce_core           :=
HCE_CLK_hce_squeeze        := eclk
HCE_PAR_hce_squeeze        := CoreIndex 0
HCE_CLK_hce_seq            := eclk
HCE_PAR_hce_seq            :=
HCE_CLK_hce_ctx            := eclk
HCE_PAR_hce_ctx            := NumEng 1 NumCtx 4
HCE_CLK_hce_disp_spill     := both
HCE_PAR_hce_disp_spill     := DataWidth 64 CoreIndex 0
HCE_CLK_hce_eng_bridge     := both
HCE_PAR_hce_eng_bridge     := DataWidth 64 CoreIndex 0 JobDepth 4 DatDepth 8 RetDepth 8
HCE_CLK_hce_ras_cdc        := both
HCE_PAR_hce_ras_cdc        := CoreIndex 0
HCE_CLK_hce_keys           := both
HCE_PAR_hce_keys           := NumKeys 2 NumCores 1 NumQueues 2 RecPend 9
# The key store names its ports after their source and destination, not their domain: its
# load, CSR and completion ports are in aclk, its engine, context store and RAS ports in eclk.
HCE_APORTS_hce_keys        := key_valid_i key_ready_o key_op_i key_slot_i key_data_i \
                              key_len_i key_policy_i key_done_* csr_key_* key_csr_* \
                              key_slot_* cpl_accept_* rec_done_i
HCE_EPORTS_hce_keys        := eng_key_* key_eng_* ctx_key_* key_ctx_* ras_key_* key_ras_*
HCE_CLK_hce_ras_escrub     := both
HCE_PAR_hce_ras_escrub     := NumCtx 4 NumKeys 2 NumCores 1
# The three RAM error crossings are one module with three parameter sets, hence three units.
HCE_MOD_hce_ras_ram_cdc_key := hce_ras_ram_cdc
HCE_CLK_hce_ras_ram_cdc_key := both
HCE_PAR_hce_ras_ram_cdc_key := CodeW 72 AddrW hce_pkg::KEY_ADDR_W NumPorts 1 \
                               Src hce_pkg::RAS_SRC_KEY
HCE_MOD_hce_ras_ram_cdc_ctx := hce_ras_ram_cdc
HCE_CLK_hce_ras_ram_cdc_ctx := both
HCE_PAR_hce_ras_ram_cdc_ctx := CodeW 72 AddrW hce_pkg::CTX_ADDR_W NumPorts 1 \
                               Src hce_pkg::RAS_SRC_CTX
HCE_MOD_hce_ras_ram_cdc_stk := hce_ras_ram_cdc
HCE_CLK_hce_ras_ram_cdc_stk := both
HCE_PAR_hce_ras_ram_cdc_stk := CodeW 72 AddrW hce_pkg::STK_ADDR_W NumPorts 1 \
                               Src hce_pkg::RAS_SRC_STACK

ifeq ($(HCE_CLK_$(HCE_UNIT)),)
$(error HCE_UNIT $(HCE_UNIT) is not a Secure-boot unit of syn/pnr/config.mk)
endif
# Read by syn/pnr/unit.sdc (the flow passes the environment to every step): the clock mode and,
# for a unit with both clocks, the name patterns of its aclk and eclk ports (a_* and e_* unless
# the unit lists its own).
export HCE_PNR_CLOCK    = $(HCE_CLK_$(HCE_UNIT))
export HCE_PNR_APORTS   = $(or $(HCE_APORTS_$(HCE_UNIT)),a_*)
export HCE_PNR_EPORTS   = $(or $(HCE_EPORTS_$(HCE_UNIT)),e_*)

export DESIGN_NAME      = $(HCE_MOD_$(HCE_UNIT))
export DESIGN_NICKNAME  = $(HCE_UNIT)
export WORK_HOME        = $(HCE_ROOT)/build/pnr/$(HCE_UNIT)

export VERILOG_FILES    = $(addprefix $(HCE_ROOT)/,$(HCE_FILES))
export VERILOG_INCLUDE_DIRS = $(HCE_ROOT)/rtl/pkg
export VERILOG_TOP_PARAMS = $(HCE_PAR_$(HCE_UNIT))
# Arrays over 4,096 bits go to RAM macros through the RAM wrappers, as in the whole block.
export VERILOG_DEFINES  = -D HCE_ASAP7_MACROS
export SDC_FILE         = $(HCE_ROOT)/syn/pnr/unit.sdc
# The mapper's delay target (abc -D): the unit's clock period, the shorter one for a unit with
# both clocks (the SDC sets the period through a Tcl variable the flow's text lookup cannot read).
ifeq ($(HCE_PNR_CLOCK),eclk)
export ABC_CLOCK_PERIOD_IN_PS = 2500
else
export ABC_CLOCK_PERIOD_IN_PS = 2000
endif
# As for the whole block: the only inferred memory over 4,096 bits is the core's read-only
# constant ROM, mapped to logic; every RAM over 4,096 bits is a macro behind the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 16384

# The RAM macros (one-port fakeram, 1R1W fakeregfile): the units that have none leave them
# unused; placement keeps MACRO_PLACE_HALO (syn/asap7.mk) around those that have them.
export ADDITIONAL_LEFS  = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
                          $(wildcard $(PLATFORM_DIR)/lef/fakeregfile*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib) \
                          $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)

# Hold repair target, every unit: the flow repairs hold after clock tree synthesis and after
# global routing, on estimated wires; the extracted parasitics of the routed layout then move
# the fast-corner slack of a short path by a few ps, below zero where the repair stopped at
# zero (a RAM error crossing's read pointer into its synchronizer's first flop, for one).
# Repairing to 20 ps leaves room for the routed parasitics. This tightens only the repair's own
# target: the constraints and the sign-off check (no negative hold slack, 0 ps, in
# syn/pnr/run.sh) are unchanged. Units: ps.
export HOLD_SLACK_MARGIN = 20
# Threads per flow step: 4 of the machine's 8 cores, so that a layout run leaves room for other
# builds (the flow's default is every core).
export NUM_CORES        = 4

include $(HCE_ROOT)/syn/asap7.mk
