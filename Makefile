# Abacus-HCE build: lint, test, elab, synth.
#   make test    self-checking unit and top-level tests (cocotb + pyuvm on Verilator): every
#                unit test on seed 1, every top-level group once (dv/top/test_top.py)
#   make test-full  the same over every top-level group, configuration and seed
#   make lint    Verilator -Wall and slang on each shipped configuration, Verible format check
#   make elab    Yosys read_slang of the whole design per configuration: no latch, loop,
#                undriven or multiply driven net
#   make synth   OpenROAD flow synthesis of the whole block, Datacenter-RoT then Secure-boot,
#                timed by OpenSTA at the ASAP7 slow corner (aclk 500 MHz, eclk 400 MHz)
#   make synth-core  the same for the unified core alone (eclk 400 MHz); synth-ctx and
#                synth-seq for the context store and the chain and tree sequencer alone;
#                synth-disp for the dispatcher alone (aclk 500 MHz, both configurations)
#   make synth-bus  the queue manager, read DMA, write DMA and completion writer alone
#                (aclk 500 MHz, both configurations); synth-ras the RAS unit alone (the same)
#   make synth-eng  the framing unit, its session control and the squeeze unit alone
#                (eclk 400 MHz; the engine sets the same parameters in both configurations)
#   make formal  SymbiYosys proofs of the small control cells (dv/formal), one line per
#                cell and parameter set; fails on any proof that fails or is not decided
#   make coverage  the `make test` suite in the coverage build (build/coverage), then the RTL's
#                line and branch coverage per unit and in total and the test plan's cover
#                points; fails under 90 % of lines or branches or on a cover point not hit
#   make mutants  the planted one-line RTL faults of dv/mutants/mutants.tsv, each on a copy in
#                build/mutants/<id>/ against its test or equivalence proof (SymbiYosys);
#                fails unless each is killed, proved equivalent or waived
#   make pnr     OpenROAD flow layout of Secure-boot unit by unit (syn/pnr): every distinct unit
#                once, synthesis to routed layout at aclk 500 MHz / eclk 400 MHz; fails unless
#                each unit is routed with no router violation and no negative setup or hold
#                slack at the slow and fast corners; PNR_UNITS="<units>" runs those units only
#   make netlist-sim  the Secure-boot netlist of make synth in Icarus (cocotb): control outputs
#                known after reset from X, one 64-byte SHA-256 job (dv/netlist); NETLIST=<path>
#                names another netlist

SHELL    := /bin/bash
ROOT     := $(abspath .)
VENV     := $(ROOT)/.venv
PY       := $(VENV)/bin/python
BUILD    := $(ROOT)/build
CONFIGS  := CONFIG_DATACENTER_ROT CONFIG_SECURE_BOOT
HCE_JOBS ?= $(shell nproc)
TOP      := hce_top
TOP_F    := rtl/top/top.f
export TMPDIR := /tmp

.PHONY: all venv lint lint-verilator lint-slang lint-format lint-sw lint-regs test test-full \
  coverage elab formal mutants synth pnr netlist-sim synth-core synth-ctx synth-seq synth-disp \
  synth-bus synth-ras synth-eng \
  regs clean $(foreach cfg,$(CONFIGS),lint-verilator-$(cfg) lint-slang-$(cfg) elab-$(cfg))

all: lint test elab

$(VENV)/.stamp: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --no-cache-dir -q -r dv/requirements.txt
	touch $@

venv: $(VENV)/.stamp

# File list flattened to the sources of the whole design.
define sources
$$($(PY) -c 'import sys; sys.path.insert(0, "dv"); import hce_sim; \
print(" ".join(hce_sim.read_filelist("$(1)")))')
endef

lint: lint-verilator lint-slang lint-format lint-sw lint-regs

# One target per configuration, so that `make -j` lints the configurations at once. Verilator
# takes an enum parameter by its value: 0 Datacenter-RoT, 1 Secure-boot.
CONFIG_ID_CONFIG_DATACENTER_ROT := 0
CONFIG_ID_CONFIG_SECURE_BOOT := 1

lint-verilator: $(addprefix lint-verilator-,$(CONFIGS))

$(addprefix lint-verilator-,$(CONFIGS)): lint-verilator-%: venv
	@echo "verilator -Wall $*"
	@verilator --lint-only -Wall -Irtl/pkg lint/verilator.vlt lint/verilator_split.vlt \
	  $(call sources,$(TOP_F)) \
	  --top-module $(TOP) -GConfig=$(CONFIG_ID_$*)

lint-slang: $(addprefix lint-slang-,$(CONFIGS))

$(addprefix lint-slang-,$(CONFIGS)): lint-slang-%: venv
	@echo "slang $*"
	@slang $$(cat lint/slang.flags | grep -v '^#') -Irtl/pkg --top $(TOP) \
	  -G Config=hce_pkg::$* $(call sources,$(TOP_F))

# Verible verifies one file per call; every file is checked before the target fails.
lint-format:
	@fail=0; for f in $$(git ls-files 'rtl/*.sv' 'dv/*.sv'); do \
	  verible-verilog-format --verify --column_limit=100 --indentation_spaces=2 $$f \
	    || { echo "format: $$f needs verible-verilog-format"; fail=1; }; \
	done; exit $$fail

lint-sw:
	@mkdir -p $(BUILD)/sw
	gcc -std=c11 -Wall -Wextra -Werror -Isw -c sw/hce_drv.c -o $(BUILD)/sw/hce_drv.o

# Simulations and builds run in parallel, one pytest-xdist worker per core (HCE_JOBS); each
# worker holds one simulation (all the pytest items of its cases) and one queued, in the order
# dv/conftest.py sets. Expected failures are strict (dv/top/known_failures.py).
PYTEST := $(PY) -m pytest -q -p no:cacheprovider -n $(HCE_JOBS)

test: venv
	$(PYTEST) dv

test-full: venv
	HCE_SUITE=full $(PYTEST) dv

# The suite under HCE_COVERAGE=1 (dv/hce_sim.py), after the count files and cover report of an
# earlier run are removed; the report is made whatever the tests gave, and the target fails if
# either failed. COVERAGE_TESTS picks pytest arguments other than the whole suite (a subset's
# figures are a subset's).
COVERAGE_TESTS ?= dv

coverage: venv
	@mkdir -p $(BUILD)/coverage
	@find $(BUILD)/coverage -name '*.dat' -delete
	@rm -f $(BUILD)/coverage/cover_report.txt
	@test_rc=0; HCE_COVERAGE=1 HCE_BUILD_DIR=$(BUILD)/coverage \
	  $(PYTEST) $(COVERAGE_TESTS) || test_rc=$$?; \
	  report_rc=0; $(PY) dv/coverage/hce_coverage.py $(BUILD)/coverage || report_rc=$$?; \
	  echo "coverage: tests exit $$test_rc, report exit $$report_rc"; \
	  [ $$test_rc -eq 0 ] && [ $$report_rc -eq 0 ]

elab: $(addprefix elab-,$(CONFIGS))

$(addprefix elab-,$(CONFIGS)): elab-%: venv
	@mkdir -p $(BUILD)/elab
	@echo "yosys read_slang $*"
	@yosys -q -l $(BUILD)/elab/$*.log -p "read_slang -Irtl/pkg --top $(TOP) \
	  -G Config=hce_pkg::$* $(call sources,$(TOP_F)); \
	  script lint/elab_check.ys"

# Every SymbiYosys job of dv/formal (one per cell, a task per parameter set).
formal:
	@HCE_BUILD_DIR=$(BUILD) bash dv/formal/run.sh

# Deliberate faults, each in a copy of the tracked files, two at a time (HCE_MUTANT_JOBS);
# `make mutants MUTANTS="c01 d02"` runs those rows only.
mutants: venv
	@$(PY) dv/mutants/hce_mutants.py run $(MUTANTS)

# One run per configuration; each fails when the flow fails or a report line is missing.
SYN_CONFIGS := datacenter_rot secure_boot

synth:
	@for cfg in $(SYN_CONFIGS); do bash syn/top/run.sh $$cfg || exit 1; done

# Secure-boot laid out unit by unit (syn/pnr/config.mk lists the units and their parameters):
# every unit is run, one at a time, and the target fails if any of them failed.
PNR_UNITS ?= hce_csr hce_qmgr hce_rdma hce_wdma hce_cpl_writer hce_disp hce_ras \
  hce_disp_spill hce_eng_bridge hce_ras_cdc hce_keys hce_ras_escrub hce_ras_ram_cdc_key \
  hce_ras_ram_cdc_ctx hce_ras_ram_cdc_stk hce_ctx hce_pad_sess hce_pad hce_squeeze hce_core \
  hce_seq

pnr:
	@bad=0; for u in $(PNR_UNITS); do \
	  bash syn/pnr/run.sh $$u || { echo "pnr: $$u failed"; bad=1; }; \
	done; exit $$bad

# The Secure-boot netlist that `make synth` writes, simulated gate by gate in Icarus; the target
# fails when the netlist is missing (make synth first).
NETLIST ?= $(BUILD)/syn_top/secure_boot/results/asap7/hce_top_secure_boot/base/1_2_yosys.v

netlist-sim: venv
	@$(PY) dv/netlist/run_netlist.py $(NETLIST)

synth-core:
	bash syn/core/run.sh

synth-ctx:
	bash syn/ctx/run.sh

synth-seq:
	bash syn/seq/run.sh

# The dispatcher alone (aclk 500 MHz), one run per configuration.
synth-disp:
	@for cfg in $(SYN_CONFIGS); do bash syn/disp/run.sh $$cfg || exit 1; done

# The bus-side units alone (aclk 500 MHz), one run per unit and configuration; every run is
# made, and the target fails if any of them failed.
BUS_UNITS := hce_qmgr hce_rdma hce_wdma hce_cpl_writer

synth-bus:
	@bad=0; for u in $(BUS_UNITS); do for cfg in $(SYN_CONFIGS); do \
	  bash syn/bus/run.sh $$u $$cfg || { echo "synth-bus: $$u $$cfg failed"; bad=1; }; \
	done; done; exit $$bad

# The RAS unit alone (aclk 500 MHz, the bus-side units' flow), one run per configuration.
synth-ras:
	@for cfg in $(SYN_CONFIGS); do bash syn/bus/run.sh hce_ras $$cfg || exit 1; done

# The engine-side units alone (eclk 400 MHz), one run per unit; every run is made, and the
# target fails if any of them failed.
ENG_UNITS := hce_pad hce_pad_sess hce_squeeze

synth-eng:
	@bad=0; for u in $(ENG_UNITS); do \
	  bash syn/eng/run.sh $$u || { echo "synth-eng: $$u failed"; bad=1; }; \
	done; exit $$bad

REGS_OUT ?= .
regs: venv
	@mkdir -p $(REGS_OUT)/sw $(REGS_OUT)/doc/registers
	$(VENV)/bin/peakrdl c-header rtl/csr/hce_regs.rdl -o $(REGS_OUT)/sw/hce_regs.h
	sed -i '1i // Generated from rtl/csr/hce_regs.rdl by `make regs` (PeakRDL c-header); do not edit.' \
	  $(REGS_OUT)/sw/hce_regs.h
	$(PY) doc/registers/gen_regs_rst.py rtl/csr/hce_regs.rdl $(REGS_OUT)/doc/registers/registers.rst

# The generated register header and register reference are what `make regs` makes now.
lint-regs: venv
	@rm -rf $(BUILD)/regs
	@$(MAKE) -s regs REGS_OUT=$(BUILD)/regs > /dev/null
	@cmp sw/hce_regs.h $(BUILD)/regs/sw/hce_regs.h || \
	  { echo "sw/hce_regs.h is not what make regs generates"; exit 1; }
	@cmp doc/registers/registers.rst $(BUILD)/regs/doc/registers/registers.rst || \
	  { echo "doc/registers/registers.rst is not what make regs generates"; exit 1; }
	@echo "generated register files current"

clean:
	rm -rf $(BUILD)
