# Layout-flow configuration of the test-chip configuration (vtm_top_testchip), make pnr: the
# whole stock flow (synthesis, floorplan, placement, clock tree, routing, finish) at both corners
# with syn/vtm.sdc (core clock 2 ns, APB clock 10 ns).
export DESIGN_NAME = vtm_top_testchip
export DESIGN_NICKNAME = vtm_top_testchip
VTM_LISTS = rtl/vtm.f rtl/top/top.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export SDC_FILE = $(VTM_ROOT)/syn/vtm.sdc

# Floorplan: a square core at 40% utilisation, leaving the router room around the RAM macros.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
