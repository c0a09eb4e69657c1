# Debug unit (rtl/dbg): lint and elaboration tops. vtm_dbg is checked in the macro-cell
# configuration (its parameter defaults); the test-chip configuration is covered by
# vtm_top_testchip, which instantiates it.
LINT_TOPS += vtm_dbg
ELAB_TOPS += vtm_dbg
