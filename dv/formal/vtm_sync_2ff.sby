# Proof of vtm_sync_2ff (k-induction, smtbmc, multiclock: clock, reset and data free in every
# global step), 2 bits with reset value 2'b01, and a cover run. Run by `make formal-sync-2ff`.
[tasks]
w2 prove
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
read_slang -G WIDTH=2 -G RESET_VALUE=1 --top vtm_sync_2ff vtm_sync_2ff.sv vtm_sync_2ff_fv.sv
prep -top vtm_sync_2ff

[files]
../../rtl/common/vtm_sync_2ff.sv
vtm_sync_2ff_fv.sv
