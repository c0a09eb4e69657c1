# Proof of vtm_rr_arb (k-induction, smtbmc) for 2, 4 and 5 requesters. Run by `make formal-rr`.
[tasks]
n2
n4
n5

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
n2: read_slang -G N=2 --top vtm_rr_arb vtm_rr_arb.sv vtm_rr_arb_fv.sv
n4: read_slang -G N=4 --top vtm_rr_arb vtm_rr_arb.sv vtm_rr_arb_fv.sv
n5: read_slang -G N=5 --top vtm_rr_arb vtm_rr_arb.sv vtm_rr_arb_fv.sv
prep -top vtm_rr_arb

[files]
../../rtl/common/vtm_rr_arb.sv
vtm_rr_arb_fv.sv
