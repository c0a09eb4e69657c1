# Layout-flow configuration of one unit alone (make syn-unit UNIT=<module>): synthesis and
# floorplan, timed at 2 ns with syn/unit.sdc. The unit's parameters keep their defaults, which are
# the macro-cell configuration's. VTM_UNIT names the module. The unit reads the shared package,
# the common cells, the register package and its own folder's file list (the folder that holds
# <module>.sv); VTM_UNIT_LISTS overrides that choice.
ifeq ($(strip $(VTM_UNIT)),)
  $(error layout flow: VTM_UNIT (the unit's module name) is not set)
endif
export DESIGN_NAME = $(VTM_UNIT)
export DESIGN_NICKNAME = $(VTM_UNIT)

VTM_UNIT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
VTM_UNIT_DIR := $(patsubst %/,%,$(dir $(shell cd $(VTM_UNIT_ROOT) && ls rtl/*/$(VTM_UNIT).sv)))
VTM_UNIT_LISTS ?= rtl/pkg/pkg.f rtl/common/common.f rtl/regs/regs.f \
  $(VTM_UNIT_DIR)/$(notdir $(VTM_UNIT_DIR)).f
VTM_LISTS = $(VTM_UNIT_LISTS)

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export SDC_FILE = $(VTM_ROOT)/syn/unit.sdc

# Floorplan: a square core at 40% utilisation, so that the unit's macros and cells fit without
# tuning per unit.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
