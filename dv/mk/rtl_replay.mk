# Rotation replay (rtl/replay): lint and elaboration top.
LINT_TOPS += vtm_rot_replay
ELAB_TOPS += vtm_rot_replay
