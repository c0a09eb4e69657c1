# Proof of vtm_rst_sync (k-induction, smtbmc, multiclock: clock, reset and test mode free in
# every global step) and a cover run. Run by `make formal-rst-sync`.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
multiclock on
timeout 170

[engines]
smtbmc yices

[script]
read_slang --top vtm_rst_sync vtm_rst_sync.sv vtm_rst_sync_fv.sv
prep -top vtm_rst_sync

[files]
../../rtl/common/vtm_rst_sync.sv
vtm_rst_sync_fv.sv
