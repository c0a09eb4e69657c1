# Layout-flow configuration of one unit alone (make syn-unit UNIT=<module>): synthesis and
# floorplan, timed at 2 ns with syn/unit.sdc. The unit's parameters keep their defaults, which are
# the macro-cell configuration's. VTM_UNIT names the module. The unit reads the block's whole
# file list (rtl/vtm.f: packages and units in dependency order, since several units import other
# units' packages or instantiate their cells, as the rotation replay does the QR engine's CSD
# rotators); the front end elaborates only the unit's hierarchy. VTM_UNIT_LISTS overrides that.
ifeq ($(strip $(VTM_UNIT)),)
  $(error layout flow: VTM_UNIT (the unit's module name) is not set)
endif
export DESIGN_NAME = $(VTM_UNIT)
export DESIGN_NICKNAME = $(VTM_UNIT)

VTM_UNIT_LISTS ?= rtl/vtm.f
VTM_LISTS = $(VTM_UNIT_LISTS)

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export SDC_FILE = $(VTM_ROOT)/syn/unit.sdc

# Floorplan: a square core at 40% utilisation, so that the unit's macros and cells fit without
# tuning per unit.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
