# Proof of vtm_ring_ctrl's state table (ring 0, every input free but the register file's start
# rule, which vtm_ring_ctrl_fv assumes): k-induction (smtbmc yices) of vtm_ring_ctrl_fv; a cover
# run reaches ABORTING from DRAINING, HALTED, a DRAIN and STEP write in HALTED, and STOPPED after
# an abort. Run by `make formal-ring`.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 20
timeout 600

[engines]
smtbmc yices

[script]
read_slang -G RING=0 --top vtm_ring_ctrl vtm_pkg.sv vtm_regs_pkg.sv vtm_jm_pkg.sv vtm_ring_ctrl.sv vtm_ring_ctrl_fv.sv
prep -top vtm_ring_ctrl

[files]
../../rtl/pkg/vtm_pkg.sv
../../rtl/regs/vtm_regs_pkg.sv
../../rtl/jobmgr/vtm_jm_pkg.sv
../../rtl/jobmgr/vtm_ring_ctrl.sv
vtm_ring_ctrl_fv.sv
