# Layout-flow configuration of the crossing check's test design (make synth-cdc-selftest):
# vtm_cdc_st_top (syn/selftest), the block's reset synchronisers and APB crossing under the
# block's port names, constrained with syn/vtm.sdc and timed with syn/vtm_timing.tcl.
# VTM_ST_COPIES: copies of source files (absolute paths, in a build folder) that replace the
# files of the same name, for the test's planted faults; empty for the design as it is.
export DESIGN_NAME = vtm_cdc_st_top
export DESIGN_NICKNAME = vtm_cdc_st_top

VTM_LISTS = rtl/vtm.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

VTM_ST_COPIES ?=
export VERILOG_FILES := $(filter-out $(addprefix %/,$(notdir $(VTM_ST_COPIES))),\
  $(VERILOG_FILES)) $(VTM_ST_COPIES) $(VTM_ROOT)/syn/selftest/vtm_cdc_st_top.sv

export SDC_FILE = $(VTM_ROOT)/syn/vtm.sdc

# Flat synthesis. For the placement and clock tree of the recovery and removal check: a fixed
# 40 um square core (about 10% utilisation), wide enough for the platform's power grid and the
# design's pins.
export SYNTH_HIERARCHICAL = 0
export DIE_AREA = 0 0 50 50
export CORE_AREA = 5 5 45 45
