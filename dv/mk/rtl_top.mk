# Top level: the two shipped configuration wrappers are lint and elaboration tops (rtl/top,
# listed in rtl/vtm.f). The Yosys elaboration of vtm_top_macro flattens the whole macro-cell
# block and needs about 9 GB of memory.
LINT_TOPS += vtm_top_macro vtm_top_testchip
ELAB_TOPS += vtm_top_macro vtm_top_testchip
