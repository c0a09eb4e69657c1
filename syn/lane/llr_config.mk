# Layout-flow configuration of the last-level/LLR unit of the detection lane alone
# (make syn-lane-llr): synthesis with the OpenROAD flow scripts, platform asap7, timed at the
# core clock (2 ns) with syn/lane/constraint.sdc (the lane-internal port budgets, shared with the
# level stage). The unit is vtm_llr_unit at the macro-cell configuration's parameters,
# K_MAX = 16 and MOD_MAX = MOD_QAM256 (its defaults; K_MAX is also set here).
export DESIGN_NAME = vtm_llr_unit
export DESIGN_NICKNAME = vtm_llr_unit
export VERILOG_TOP_PARAMS = K_MAX 16

VTM_LISTS = rtl/pkg/pkg.f rtl/common/common.f rtl/lane/lane.f

include $(dir $(lastword $(MAKEFILE_LIST)))../config/common.mk

export SDC_FILE = $(VTM_ROOT)/syn/lane/constraint.sdc

# Floorplan (used only if the flow is run past synthesis): square core at 40% utilisation.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
