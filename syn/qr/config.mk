# Layout-flow configuration of the QR engine alone (make syn-qr): synthesis with the OpenROAD
# flow scripts, platform asap7, timed at the core clock (2 ns) with syn/qr/constraint.sdc. The
# engine's parameter MOD_MAX keeps its default (MOD_QAM256, the macro-cell configuration's).
export DESIGN_NAME = vtm_qr_engine
export DESIGN_NICKNAME = vtm_qr_engine

VTM_LISTS = rtl/pkg/pkg.f rtl/common/common.f rtl/qr/qr.f

include $(dir $(lastword $(MAKEFILE_LIST)))../config/common.mk

export SDC_FILE = $(VTM_ROOT)/syn/qr/constraint.sdc

# Hierarchical synthesis: modules keep their boundaries, so the many identical micro-rotation
# stages are mapped once each and ABC works on module-sized netlists (the flat engine takes ABC
# well over half an hour). Timing is still analysed across the whole hierarchy.
export SYNTH_HIERARCHICAL = 1

# Floorplan (used only if the flow is run past synthesis): square core at 40% utilisation.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
