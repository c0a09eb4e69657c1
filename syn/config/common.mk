# Settings shared by the block's layout-flow configurations (OpenROAD flow scripts, platform
# asap7). Each config.mk sets DESIGN_NAME, VTM_LISTS (the .f file lists it reads, relative to
# the repository root) and SDC_FILE, then includes this file. dv/mk/syn.mk starts the flow.
VTM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

export PLATFORM = asap7

# Synthesis: slang reads the SystemVerilog as it is; -noabc keeps Yosys's own adder and
# multiplier architectures (the flow maps them with its Kogge-Stone adder library) instead of
# letting ABC restructure the arithmetic; the platform's full-adder map is not used (empty
# ADDER_MAP_FILE) for the same reason. ABC still maps the remaining logic to cells, timed at
# the core clock period (2,000 ps).
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export ABC_CLOCK_PERIOD_IN_PS = 2000

# Timing corners: slow (WC: 0.63 V, 100 C) for setup, fast (BC: 0.77 V, 25 C) for hold; every
# flow step and the timing report see both. The RAM macros have one Liberty view, used at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros: the layout-flow views of the RAM wrappers (syn/ram/vtm_ram_1p.sv,
# syn/ram/vtm_ram_1r1w_wm.sv) replace rtl/common's behavioural ones and map every array over
# 4,096 bits to these platform macros; smaller arrays stay in flops. rtl/common/vtm_ram_1r1w.sv
# is read as it is (vtm_ram_1r1w_wm with MASKED = 0: here its flow view). syn/ram also holds a
# simulation model of each macro, which synthesis treats as a black box (Liberty view).
VTM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(VTM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(VTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
# Memory guard: the flow refuses an inferred memory above SYNTH_MEMORY_MAX_BITS, and the limit is
# the platform's default of 4,096 bits, set here so that no other setting can raise it. The RAM
# wrappers map every array over 4,096 bits to a macro, so an inferred memory above the limit can
# only be an array written outside them, which the guard then stops.
export SYNTH_MEMORY_MAX_BITS = 4096

# Source files: the flat list of VTM_LISTS, with the RAM wrappers swapped for their flow views.
# A missing list or file stops the flow here.
VTM_FLIST := $(shell $(VTM_ROOT)/syn/flist.sh $(VTM_LISTS) || echo VTM_FLIST_FAILED)
ifneq ($(filter VTM_FLIST_FAILED,$(VTM_FLIST)),)
  $(error layout flow: cannot expand the file lists $(VTM_LISTS))
endif
VTM_BEHAVIOURAL_RAMS = $(VTM_ROOT)/rtl/common/vtm_ram_1p.sv \
  $(VTM_ROOT)/rtl/common/vtm_ram_1r1w_wm.sv
# Clock gates: the behavioural vtm_clk_gate is swapped for its flow view (syn/cg), which is the
# platform's integrated clock gate cell through the flow's OPENROAD_CLKGATE map (the define
# selects the cell in the map file); the cell's enable is then timed as a clock-gating check.
VTM_BEHAVIOURAL_CG = $(VTM_ROOT)/rtl/common/vtm_clk_gate.sv
export VERILOG_DEFINES += -D OPENROAD_CLKGATE
export VERILOG_FILES = $(filter-out $(VTM_BEHAVIOURAL_RAMS) $(VTM_BEHAVIOURAL_CG),$(VTM_FLIST)) \
  $(sort $(wildcard $(VTM_ROOT)/syn/ram/*.sv)) $(VTM_ROOT)/syn/cg/vtm_clk_gate.sv
