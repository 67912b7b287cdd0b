# ============================================================================
# config.mk : OpenROAD flow settings for ASAP7 synthesis
# ============================================================================

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
TOP_DIR := $(abspath $(SYN_DIR)/..)

# DESIGN_NAME picks the top, the whole core or one unit (mqv_ibm, ...)
export PLATFORM    = asap7
export DESIGN_NAME ?= mqv_core

# Units not yet instantiated in the core follow the core's file list
CORE_FILES = $(addprefix $(TOP_DIR)/,$(shell grep -v '^\#' $(TOP_DIR)/rtl/mqv_core.f))
UNIT_FILES = $(filter-out $(CORE_FILES),$(wildcard $(TOP_DIR)/rtl/mqv_*.sv))

export VERILOG_FILES   = $(CORE_FILES) $(UNIT_FILES)
# MQV_ASAP7_ICG puts the platform's integrated clock gate cell in
# mqv_clock_gate, which the timer checks as a gate, where the behavioural latch
# would be timed as a data path through the latch
export VERILOG_DEFINES = -D MQV_FAKERAM -D MQV_ASAP7_ICG
export SDC_FILE        = $(SYN_DIR)/constraints.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Modules are mapped one at a time, which keeps ABC's run time and memory
# within reach for the whole core and keeps unit names on every cell
export SYNTH_HIERARCHICAL = 1

# Every module is kept, because the platform's size estimate flattens modules
# built of wide word-level cells, and ABC then runs for hours on one netlist
export SYNTH_MINIMUM_KEEP_SIZE = 0

# The RAM wrappers place cell banks on fakeram7_256x256 and deep 1R1W arrays
# on fakeregfile_128x64
RAM_MACROS = fakeram7_256x256 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# ============================================================================
# Corners, slow for setup and fast for hold
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2

# ============================================================================
# Layout
# ============================================================================

export PLACE_DENSITY    ?= 0.60
export CORE_ASPECT_RATIO = 1

# Units carry thousands of ports, so pins take two layers each way at every
# track, and the blocks with the most ports per cell are given a larger core
# to reach the perimeter their pins need
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
PIN_BOUND              = mqv_reseq mqv_load_mon mqv_regs mqv_credit mqv_ecs

# The reset synchronizer is a few cells, so its core is set by hand
ifeq ($(DESIGN_NAME),mqv_reset_sync)
export DIE_AREA  = 0 0 12 12
export CORE_AREA = 1 1 11 11
else ifneq ($(filter $(DESIGN_NAME),$(PIN_BOUND)),)
export CORE_UTILIZATION ?= 20
else
export CORE_UTILIZATION ?= 40
endif

# make pnr names the blocks laid out with the buffers of MqvLayoutCfg in
# LAYOUT_REDUCED, and make synth names none
ifneq ($(filter $(DESIGN_NAME),$(LAYOUT_REDUCED)),)
export VERILOG_TOP_PARAMS = Cfg mqv_pkg::MqvLayoutCfg
endif

# The reset tree is buffered by repair_design before clock tree synthesis,
# so the reset cut of the constraints file is lifted there and recovery and
# removal are timed and repaired from then on
export PRE_CTS_TCL = $(SYN_DIR)/pnr_reset.tcl

# The timing repair of the clock tree step runs in pnr_cts.tcl instead
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(SYN_DIR)/pnr_cts.tcl
