# Layout-flow configuration of one unit through the whole stock flow (make pnr-unit
# UNIT=<module>): synthesis, floorplan with macro placement, power grid, placement, clock tree,
# global and detailed routing, finish; timed at 2 ns with syn/unit.sdc at both corners.
# VTM_UNIT names the module; dv/mk/syn.mk passes the parameters that the test-chip top gives
# the unit's instance (VERILOG_TOP_PARAMS, read from the top's front end by
# syn/macro_units.py params). Like unit.mk, the unit reads the block's whole file list and the
# front end elaborates only the unit's hierarchy.
ifeq ($(strip $(VTM_UNIT)),)
  $(error layout flow: VTM_UNIT (the unit's module name) is not set)
endif
export DESIGN_NAME = $(VTM_UNIT)
export DESIGN_NICKNAME = $(VTM_UNIT)

VTM_LISTS = rtl/vtm.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export SDC_FILE = $(VTM_ROOT)/syn/unit.sdc

# Flat synthesis, as make syn-unit: the unit's netlist is optimised across its submodules.
export SYNTH_HIERARCHICAL = 0

# Floorplan: a square core at 40% utilisation (PNR_UNIT_UTIL overrides it for a second attempt),
# the platform's placement density (0.60) and a 2 um core margin for the unit's pins.
PNR_UNIT_UTIL ?= 40
export CORE_UTILIZATION = $(PNR_UNIT_UTIL)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# RAM macros (the register-file and single-port RAM macros of common.mk, where a unit's arrays
# exceed 4,096 bits): the flow's macro placer places them; MACRO_PLACE_HALO (common.mk, 2 um
# each side) keeps standard cells away from their pins; the platform's power grid
# (grid_strategy-M1-M2-M5-M6.tcl) gives each macro a grid with a 2 um halo that connects the
# macro's M4 power pins to the M5 stripes, and cuts the M1/M2 rails under it. The macros have no
# layout view in the platform, only LEF and Liberty: the final GDS merge must allow them empty
# (the platform's default pattern covers the fakeram macros only, not the register files).
export GDS_ALLOW_EMPTY = fake(ram|regfile).*
