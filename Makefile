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

# Generated C++ is built at -O1 (Verilator's default is -Os) and Verilator's
# runtime library at -O2. On the chassis core, gcc takes about a quarter less
# time at -O1 than at -O2, and the chassis tests run within 1% of their time
# at -O2. Functions are split small because gcc's time grows faster than
# linearly with their size.
RTL_OPT   ?= -O2
CORE_OPT  ?= -O1
TB_OPT    ?= -O1
VL_FLAGS  := --timing --assert --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style -Irtl --output-split-cfuncs 2000
SIM_FLAGS := --binary $(VL_FLAGS) -j $(JOBS) \
             -MAKEFLAGS OPT_FAST=$(TB_OPT) -MAKEFLAGS OPT_GLOBAL=$(RTL_OPT)

# Under make -j N every C++ compile draws from the same N jobs, so that a
# build never waits behind another while a core is free. Verilator drops its
# own -j when it finds the job pool, and the chassis does the same here.
SUB_JOBS   = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

# The chassis verilates one core once, through a parameterless wrapper, and
# shares it among the eight instances. The core and the testbench are then
# built apart, each with its own precompiled headers.
CHASSIS_FLAGS := --cc --exe --main --hierarchical dv/tb/mqv_tb_core_wrap.vlt
CORE_WRAP     := Vmqv_tb_core_wrap

# The chassis testbench builds its files over 4 MiB, the test sequence, at
# -O0, because the core takes nearly all of a chassis test's time. Unit
# builds do so only where the sequence is little of the test's time.
BIG_FILES     := --file=$(CURDIR)/dv/scripts/big_files.mk

# Processor seconds (user and system) of a recipe's own commands, which the
# CI summary adds up per step
CPU_DIR    = $(BUILD)/cpu
cpu_record = times >$(CPU_DIR)/$(1).times; awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, t, "m"); \
               sub("s", "", t[2]); s[i] = t[1] * 60 + t[2] } printf "%s %.1f %.1f\n", "$(1)", s[1], s[2] }' \
               $(CPU_DIR)/$(1).times >$(CPU_DIR)/$(1).cpu

.PHONY: all lint elab test test_long unit chassis chassis_small model sweep measure mutants synth pnr clean \
        ci test_chassis test_small test_unit

all: lint elab test

# ============================================================================
# Lint and elaboration
# ============================================================================

lint:
	@mkdir -p $(CPU_DIR)
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP) \
	  && slang --top $(TOP) -Werror $$(grep -v '^#' $(RTL_F)); rc=$$?; $(call cpu_record,lint); exit $$rc
	@echo "lint: clean"

elab:
	@mkdir -p $(BUILD) $(CPU_DIR)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys; rc=$$?; $(call cpu_record,elab); exit $$rc
	@echo "elab: clean"

# ============================================================================
# Simulation
# ============================================================================

# Unit builds keep one object per generated file, so that a mutant
# recompiles only the files it changes. The egress buffer unit is verilated
# without the DFG pass, because it adds and drops class members there for a
# one-line change, and a changed class header recompiles the whole unit. Its
# files are three times the default size, because every file loads an 80 MB
# precompiled header, and its test sequence needs over a hundred files at
# the default size.
UNIT_FLAGS_ebm := -fno-dfg --output-split 60000

# Units whose test sequence is built at -O0 (dv/scripts/big_files.mk),
# because it is most of their code and little of their run time
SEQ_UNITS := dispatch ebm
SEQ_FLAGS  = $(if $(filter $(1),$(SEQ_UNITS)),-MAKEFLAGS $(BIG_FILES) -MAKEFLAGS BIG_SEQUENCE=1)

.SECONDEXPANSION:
$(BUILD)/unit/%/sim: dv/unit/%/files.f $$(wildcard dv/unit/$$*/*.sv) $(wildcard rtl/*.sv)
	@mkdir -p $(BUILD)/unit/$* $(CPU_DIR)
	+$(VERILATOR) $(SIM_FLAGS) $(UNIT_FLAGS_$*) $(call SEQ_FLAGS,$*) --output-groups 0 \
	  --top-module tb_mqv_$* -f dv/unit/$*/files.f \
	  dv/unit/$*/tb_mqv_$*.sv --Mdir $(BUILD)/unit/$* -o sim >$(BUILD)/unit_$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/unit_$*.build.log; exit 1; }; $(call cpu_record,build_unit_$*)

# The small build gives every core a 512-cell egress buffer
CHASSIS_DEFS_chassis       :=
CHASSIS_DEFS_chassis_small := +define+MQV_TB_SMALL_EBUF

# In CI the chassis build runs first, in a make of its own, and the other
# builds wait for it. The chassis tests are the longest chain, and make
# queues a job that finds no free slot behind every job that became ready
# before it, so they would otherwise start after the last unit build. The
# small build then takes the testbench objects that the two builds share
# from the cache. A failed chassis build leaves no binary, so the chassis
# tests fail while the other steps still run.
ifneq ($(filter ci,$(MAKECMDGOALS)),)
CHASSIS_GOAL := chassis_first
.PHONY: chassis_first
chassis_first:
	+$(MAKE) --no-print-directory $(BUILD)/chassis/sim || rm -f $(BUILD)/chassis/sim
$(BUILD)/chassis_small/sim $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/sim) $(BUILD)/model/sim: | chassis_first
else
CHASSIS_GOAL := chassis
endif

$(BUILD)/chassis/sim $(BUILD)/chassis_small/sim: $(BUILD)/%/sim: $(wildcard rtl/*.sv rtl/*.f dv/tb/* dv/model/*)
	@mkdir -p $(BUILD) $(CPU_DIR)
	{ $(VERILATOR) $(VL_FLAGS) $(CHASSIS_FLAGS) $(CHASSIS_DEFS_$*) --top-module tb_mqv_chassis \
	    -f $(RTL_F) -f dv/tb/tb.f --Mdir $(BUILD)/$* -o sim \
	  && $(MAKE) -C $(BUILD)/$*/$(CORE_WRAP) -f $(CORE_WRAP).mk $(SUB_JOBS) \
	       VM_PREFIX=$(CORE_WRAP) OPT_FAST=$(CORE_OPT) OPT_GLOBAL=$(RTL_OPT) \
	  && $(MAKE) -C $(BUILD)/$* -f Vtb_mqv_chassis.mk $(BIG_FILES) $(SUB_JOBS) \
	       OPT_FAST=$(TB_OPT) OPT_GLOBAL=$(RTL_OPT); } >$(BUILD)/$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/$*.build.log; exit 1; }; $(call cpu_record,build_$*)

$(BUILD)/model/sim: $(wildcard dv/model/*)
	@mkdir -p $(BUILD)/model $(CPU_DIR)
	+$(VERILATOR) $(SIM_FLAGS) --top-module mqv_model_selftest -f dv/model/selftest.f \
	  --Mdir $(BUILD)/model -o sim >$(BUILD)/model.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/model.build.log; exit 1; }; $(call cpu_record,build_model)

unit: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/sim) $(BUILD)/model/sim

chassis: $(BUILD)/chassis/sim

chassis_small: $(BUILD)/chassis_small/sim

test: unit chassis chassis_small
	dv/scripts/run_tests.sh $(BUILD)

# One kind of test each
test_chassis: $(CHASSIS_GOAL)
	@mkdir -p $(CPU_DIR)
	TEST_KINDS=chassis dv/scripts/run_tests.sh $(BUILD); rc=$$?; $(call cpu_record,test_chassis); exit $$rc

test_small: chassis_small
	@mkdir -p $(CPU_DIR)
	TEST_KINDS=chassis_small dv/scripts/run_tests.sh $(BUILD); rc=$$?; $(call cpu_record,test_small); exit $$rc

test_unit: unit
	@mkdir -p $(CPU_DIR)
	TEST_KINDS="unit model" dv/scripts/run_tests.sh $(BUILD); rc=$$?; $(call cpu_record,test_unit); exit $$rc

# Chassis tests too long for CI
test_long: chassis
	TEST_LIST=dv/tests/long.txt dv/scripts/run_tests.sh $(BUILD)

# Each row of dv/mutants/table.tsv on a copy of the tree, against its unit test
mutants: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/sim)
	@mkdir -p $(CPU_DIR)
	python3 dv/scripts/mutants.py --build $(BUILD) run --jobs $(JOBS); rc=$$?; $(call cpu_record,mutants); exit $$rc

# ============================================================================
# CI
# ============================================================================

# Run under make -j, so that the builds, the tests and the mutant rows share
# one pool. Mutants do not wait for the unit tests, so that a failed unit
# test still leaves every mutant row to run.
ci: test_chassis test_small lint elab test_unit mutants

# ============================================================================
# Outside CI
# ============================================================================

model:
	dv/murphi/run.sh $(BUILD)/murphi

# Chassis runs of 15,000 warm-up and 35,000 measured slots, MEASURE_JOBS at
# a time (all at once if empty). MEASURE_SET=ctrl picks the runs of the
# dedicated control cell target, MEASURE_SIM=chassis_small runs them on the
# 512-cell egress buffer with random host backpressure, and MEASURE_ARGS adds
# plusargs (+warm, +measured, +link_sleep).
MEASURE_SET       ?= main
MEASURE_RUNS_main := uniform:0.3 uniform:0.6 uniform:0.9 bursty:0.3 bursty:0.6 bursty:0.9 \
                     transdiag:0.3 transdiag:0.6 transdiag:0.9 uniform:0.1
MEASURE_RUNS_ctrl := bursty:0.9 transdiag:0.9 bursty:0.6 transdiag:0.6 uniform:0.9 \
                     bursty:0.35 transdiag:0.35 uniform:0.6 uniform:0.35
MEASURE_RUNS      ?= $(MEASURE_RUNS_$(MEASURE_SET))
MEASURE_JOBS      ?=
MEASURE_SIM       ?= chassis
MEASURE_ARGS      ?=
MEASURE_DIR  := $(BUILD)/measure$(if $(filter-out chassis,$(MEASURE_SIM)),/$(MEASURE_SIM))

measure: $(BUILD)/$(MEASURE_SIM)/sim
	@mkdir -p $(MEASURE_DIR)
	@for run in $(MEASURE_RUNS); do \
	  pattern=$${run%:*}; load=$${run#*:}; log=$(MEASURE_DIR)/$$pattern-$$load.log; \
	  while [ -n "$(MEASURE_JOBS)" ] && [ $$(jobs -rp | wc -l) -ge 0$(MEASURE_JOBS) ]; do sleep 10; done; \
	  ( start=$$(date +%s); \
	    $(BUILD)/$(MEASURE_SIM)/sim +verilator+rand+reset+2 +verilator+seed+1 +test=measure \
	      +pattern=$$pattern +load=$$load $(MEASURE_ARGS) >$$log 2>&1; \
	    echo "$$? $$(( $$(date +%s) - start ))" >$$log.rc ) & \
	done; wait
	@failed=0; \
	for run in $(MEASURE_RUNS); do \
	  pattern=$${run%:*}; load=$${run#*:}; log=$(MEASURE_DIR)/$$pattern-$$load.log; \
	  read -r rc secs <$$log.rc; \
	  printf '%-8s %-5s %5ss rc=%s %s\n' $$pattern $$load $$secs $$rc \
	    "$$(grep -h 'measured:' $$log | sed 's/^ *measured: //')"; \
	  grep -h 'FAIL' $$log | head -n 5 | sed 's/^/    /'; \
	  [ "$$rc" -eq 0 ] || failed=$$((failed + 1)); \
	done; \
	echo "measure: $$failed of $(words $(MEASURE_RUNS)) runs failed a check"; \
	[ $$failed -eq 0 ]

sweep:
	$(VERILATOR) $(SIM_FLAGS) --top-module mqv_model_sweep -f dv/model/sweep.f \
	  --Mdir $(BUILD)/sweep -o sweep >$(BUILD)/sweep.build.log 2>&1 || { tail -n 30 $(BUILD)/sweep.build.log; exit 1; }
	$(BUILD)/sweep/sweep

# OpenROAD flow synthesis and netlist timing of each design in SYN_DESIGNS.
# The units are run one by one at full size. SYN_DESIGNS=mqv_core runs the
# whole core, which takes hours and over 6 GB in Yosys.
SYN_DESIGNS ?= mqv_reseq mqv_link_rx mqv_ebm mqv_dispatch mqv_host_ingress mqv_ibm \
               mqv_arbiter mqv_load_mon mqv_credit mqv_ecs mqv_link_tx mqv_pair_seq mqv_regs \
               mqv_restart mqv_link mqv_slot_timer
SYN_WORK    := $(abspath $(BUILD))/syn
FLOW         = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(JOBS)
SYN_FLOW     = $(FLOW) WORK_HOME=$(SYN_WORK)

synth: $(foreach d,$(SYN_DESIGNS),$(SYN_WORK)/$(d).rpt)

# The synthesis time is kept only from a call that rebuilt the netlist. The
# timer runs on one thread, because its thread pool spins and stalls for tens
# of minutes on a loaded machine.
$(SYN_WORK)/%.rpt: $(wildcard rtl/*.sv) $(RTL_F) syn/config.mk syn/constraints.sdc syn/timing.tcl
	@mkdir -p $(SYN_WORK)
	start=$$(date +%s); $(SYN_FLOW) DESIGN_NAME=$* synth \
	  && odb=$(SYN_WORK)/results/asap7/$*/base/1_synth.odb \
	  && if [ $$(stat -c %Y $$odb) -ge $$start ]; then \
	       echo "synthesis s     $$(( $$(date +%s) - start ))" >$(SYN_WORK)/$*.time; fi
	$(SYN_FLOW) DESIGN_NAME=$* NUM_CORES=1 run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing
	cat $(SYN_WORK)/$*.time $(SYN_WORK)/reports/asap7/$*/base/timing.rpt >$@
	@cat $@

# Layout of each block by the OpenROAD flow to the routed design, then the
# sign-off checks of syn/pnr_check.tcl and the gate-level reset check. A
# block's report is kept only when it passed, so a failed block is run again
# by the next call. The summary fails on any block without a passing report.
#
# The units of PNR_REDUCED are laid out whole with the buffers of
# MqvLayoutCfg, the fabric links link unit by link unit, and every other unit
# whole at full size.
PNR_WHOLE   := mqv_slot_timer mqv_reset_sync mqv_restart mqv_load_mon mqv_arbiter mqv_regs
PNR_REDUCED := mqv_reseq mqv_credit mqv_ecs mqv_dispatch mqv_host_ingress mqv_ibm mqv_ebm
PNR_LINK    := mqv_link_rx mqv_link_pm mqv_pair_seq mqv_link_tx
PNR_DESIGNS ?= $(PNR_WHOLE) $(PNR_LINK) $(PNR_REDUCED)
PNR_WORK    := $(abspath $(BUILD))/pnr
PNR_FLOW     = $(FLOW) WORK_HOME=$(PNR_WORK) LAYOUT_REDUCED="$(PNR_REDUCED)"

pnr:
	@mkdir -p $(PNR_WORK)
	-$(MAKE) --no-print-directory -k $(foreach d,$(PNR_DESIGNS),$(PNR_WORK)/$(d).rpt)
	@fail=0; for d in $(PNR_DESIGNS); do \
	  if [ -f $(PNR_WORK)/$$d.rpt ]; then echo "pnr $$d: pass"; \
	  elif [ -f $(PNR_WORK)/$$d.check ]; then echo "pnr $$d: $$(grep -h -E '^(result|gate reset)' $(PNR_WORK)/$$d.check | tr '\n' ' ')"; fail=1; \
	  else echo "pnr $$d: FAIL, the flow stopped (log in $(PNR_WORK)/$$d.log)"; fail=1; fi; \
	done; exit $$fail

$(PNR_WORK)/%.rpt: $(wildcard rtl/*.sv) $(RTL_F) syn/config.mk syn/constraints.sdc syn/pnr_reset.tcl \
                   syn/pnr_cts.tcl syn/pnr_check.tcl syn/gate_reset.py
	@mkdir -p $(PNR_WORK)
	rm -f $(PNR_WORK)/$*.check
	$(PNR_FLOW) DESIGN_NAME=$* finish >$(PNR_WORK)/$*.log 2>&1 || { tail -n 20 $(PNR_WORK)/$*.log; exit 1; }
	$(PNR_FLOW) DESIGN_NAME=$* NUM_CORES=1 run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
	  RUN_LOG_NAME_STEM=pnr_check >>$(PNR_WORK)/$*.log 2>&1
	cp $(PNR_WORK)/reports/asap7/$*/base/pnr_check.rpt $(PNR_WORK)/$*.check
	python3 syn/gate_reset.py $(PNR_WORK)/results/asap7/$*/base/6_final.v $* $(PNR_WORK)/gate/$* \
	  2>&1 | tail -n 1 >>$(PNR_WORK)/$*.check
	@cat $(PNR_WORK)/$*.check
	grep -q '^result *pass' $(PNR_WORK)/$*.check && grep -q '^gate reset: pass' $(PNR_WORK)/$*.check
	cp $(PNR_WORK)/$*.check $@

clean:
	rm -rf $(BUILD)
