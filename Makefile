# ============================================================================
# Makefile : lint, elaboration, tests, model and flow targets
# ============================================================================

SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_F     := rtl/mqv_core.f
TOP       := mqv_core
UNITS     := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))
SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style -Irtl -j $(JOBS)

.PHONY: all lint elab test unit chassis model sweep mutants synth pnr clean

all: lint elab test

# ============================================================================
# Lint and elaboration
# ============================================================================

lint:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP)
	slang --top $(TOP) -Werror $$(grep -v '^#' $(RTL_F))
	@echo "lint: clean"

elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys
	@echo "elab: clean"

# ============================================================================
# Simulation
# ============================================================================

.SECONDEXPANSION:
$(BUILD)/unit/%/sim: dv/unit/%/files.f $$(wildcard dv/unit/$$*/*.sv) $(wildcard rtl/*.sv)
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(SIM_FLAGS) --top-module tb_mqv_$* -f dv/unit/$*/files.f \
	  dv/unit/$*/tb_mqv_$*.sv --Mdir $(BUILD)/unit/$* -o sim >$(BUILD)/unit_$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/unit_$*.build.log; exit 1; }

$(BUILD)/chassis/sim: $(wildcard rtl/*.sv rtl/*.f dv/tb/* dv/model/*)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) --top-module tb_mqv_chassis -f $(RTL_F) -f dv/tb/tb.f \
	  --Mdir $(BUILD)/chassis -o sim >$(BUILD)/chassis.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/chassis.build.log; exit 1; }

$(BUILD)/model/sim: $(wildcard dv/model/*)
	@mkdir -p $(BUILD)/model
	$(VERILATOR) $(SIM_FLAGS) --top-module mqv_model_selftest -f dv/model/selftest.f \
	  --Mdir $(BUILD)/model -o sim >$(BUILD)/model.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/model.build.log; exit 1; }

unit: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/sim) $(BUILD)/model/sim

chassis: $(BUILD)/chassis/sim

test: unit chassis
	dv/scripts/run_tests.sh $(BUILD)

# Each mutant of dv/mutants/table.tsv on a copy of the tree, against its test
mutants:
	python3 dv/scripts/mutants.py run --build $(BUILD) --jobs 4

# ============================================================================
# Outside CI
# ============================================================================

model:
	dv/murphi/run.sh $(BUILD)/murphi

sweep:
	$(VERILATOR) $(SIM_FLAGS) --top-module mqv_model_sweep -f dv/model/sweep.f \
	  --Mdir $(BUILD)/sweep -o sweep >$(BUILD)/sweep.build.log 2>&1 || { tail -n 30 $(BUILD)/sweep.build.log; exit 1; }
	$(BUILD)/sweep/sweep

# OpenROAD flow synthesis and netlist timing of each design in SYN_DESIGNS.
# The units are run one by one at full size. SYN_DESIGNS=mqv_core runs the
# whole core, which takes hours and over 6 GB in Yosys.
SYN_DESIGNS ?= mqv_host_ingress mqv_ibm mqv_dispatch mqv_pair_seq mqv_link_tx mqv_link_rx \
               mqv_reseq mqv_ebm mqv_regs
SYN_WORK    := $(abspath $(BUILD))/syn
SYN_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(JOBS)

synth: $(foreach d,$(SYN_DESIGNS),$(SYN_WORK)/$(d).rpt)

$(SYN_WORK)/%.rpt: $(wildcard rtl/*.sv) $(RTL_F) syn/config.mk syn/constraints.sdc syn/timing.tcl
	$(SYN_FLOW) DESIGN_NAME=$* synth
	$(SYN_FLOW) DESIGN_NAME=$* run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing
	cp $(SYN_WORK)/reports/asap7/$*/base/timing.rpt $@
	@cat $@

clean:
	rm -rf $(BUILD)
