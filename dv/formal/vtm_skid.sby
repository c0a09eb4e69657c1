# Proof of vtm_skid (k-induction, smtbmc) and a cover run (one transfer per cycle and a full
# buffer are reachable). Run by `make formal-skid`.
[tasks]
w4 prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
timeout 170

[engines]
smtbmc yices

[script]
read_slang -G WIDTH=4 --top vtm_skid vtm_skid.sv vtm_skid_fv.sv
prep -top vtm_skid

[files]
../../rtl/common/vtm_skid.sv
vtm_skid_fv.sv
