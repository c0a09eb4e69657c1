# Layout-flow configuration of the macro-cell configuration (vtm_top_macro), make synth:
# synthesis only, then static timing of the synthesized netlist at both corners with
# syn/vtm.sdc (core clock 2 ns, APB clock 10 ns).
export DESIGN_NAME = vtm_top_macro
export DESIGN_NICKNAME = vtm_top_macro
VTM_LISTS = rtl/vtm.f rtl/top/top.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

export SDC_FILE = $(VTM_ROOT)/syn/vtm.sdc

# Hierarchical synthesis: modules above SYNTH_MINIMUM_KEEP_SIZE (in NAND2 equivalents) keep
# their boundaries, so ABC works on module-sized netlists instead of the whole block (a flat QR
# engine alone takes ABC well over half an hour), and the flow's cell report (synth_stat.txt)
# gives the cells of each kept module. The slang front end makes one module per instance, so
# repeated units are still mapped once per instance. Logic is not optimised across a kept
# boundary (constants and unused outputs do not propagate through it; in vtm_job_mgr the
# platform's default keep size of 1,000 costs 16% more cells and 260 ps of slack against a
# flat run), so the keep size is 10,000: the units and their large stages keep their
# boundaries, their small submodules are merged into them. The netlist is flattened when
# OpenROAD reads it, so timing sees the whole design.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000

# Units that make synth times by a Liberty timing model and a LEF abstract instead of their
# netlist (dv/mk/syn.mk, SYN_MACRO_ABSTRACT; empty otherwise).
VTM_ABSTRACT_LEFS ?=
VTM_ABSTRACT_WC_LIBS ?=
VTM_ABSTRACT_BC_LIBS ?=
export ADDITIONAL_LEFS += $(VTM_ABSTRACT_LEFS)
export WC_LIB_FILES += $(VTM_ABSTRACT_WC_LIBS)
export BC_LIB_FILES += $(VTM_ABSTRACT_BC_LIBS)
