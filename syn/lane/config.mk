# Layout-flow configuration of one K-Best level stage alone (make syn-lane-level): synthesis
# with the OpenROAD flow scripts, platform asap7, timed at the core clock (2 ns) with
# syn/lane/constraint.sdc. The stage is the last one (ST = 6: the imaginary row of layer 0,
# whose first-child block cancels the most interference and whose paths carry the most symbols)
# with the macro-cell configuration's K_MAX = 16 and MOD_MAX = MOD_QAM256.
export DESIGN_NAME = vtm_kb_level
export DESIGN_NICKNAME = vtm_kb_level
export VERILOG_TOP_PARAMS = ST 6

VTM_LISTS = rtl/pkg/pkg.f rtl/common/common.f rtl/lane/lane.f

include $(dir $(lastword $(MAKEFILE_LIST)))../config/common.mk

export SDC_FILE = $(VTM_ROOT)/syn/lane/constraint.sdc

# Floorplan (used only if the flow is run past synthesis): square core at 40% utilisation.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
