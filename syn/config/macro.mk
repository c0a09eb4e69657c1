# Layout-flow configuration of the macro-cell configuration (vtm_top_macro), make synth:
# synthesis only, then static timing of the synthesized netlist at both corners with
# syn/vtm.sdc (core clock 2 ns, APB clock 10 ns).
export DESIGN_NAME = vtm_top_macro
export DESIGN_NICKNAME = vtm_top_macro
VTM_LISTS = rtl/vtm.f rtl/top/top.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export SDC_FILE = $(VTM_ROOT)/syn/vtm.sdc

# Hierarchical synthesis: modules above the platform's keep size (SYNTH_MINIMUM_KEEP_SIZE, 1,000
# NAND2 equivalents on asap7) keep their boundaries, so each distinct module is mapped once
# however often it is instantiated (two QR engines, four lanes, their repeated stages), ABC works
# on module-sized netlists, and the flow's cell report (synth_stat.txt) gives the cells of each
# unit. The netlist is flattened when OpenROAD reads it, so timing sees the whole design.
export SYNTH_HIERARCHICAL = 1
