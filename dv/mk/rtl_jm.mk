# APB crossing, register file and job manager: lint and elaboration tops.
LINT_TOPS += vtm_apb_cdc vtm_regs vtm_job_mgr
ELAB_TOPS += vtm_apb_cdc vtm_regs vtm_job_mgr
