# Layout-flow configuration of the macro-cell configuration (vtm_top_macro), make synth:
# synthesis only, then static timing of the synthesized netlist at both corners with
# syn/vtm.sdc (core clock 2 ns, APB clock 10 ns).
export DESIGN_NAME = vtm_top_macro
export DESIGN_NICKNAME = vtm_top_macro
VTM_LISTS = rtl/vtm.f rtl/top/top.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export SDC_FILE = $(VTM_ROOT)/syn/vtm.sdc
