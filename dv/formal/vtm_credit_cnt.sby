# Proof of vtm_credit_cnt (k-induction, smtbmc) in two sizes. Run by `make formal-credit`.
[tasks]
m4
m5

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
m4: read_slang -G MAX=4 -G INIT=4 --top vtm_credit_cnt vtm_credit_cnt.sv vtm_credit_cnt_fv.sv
m5: read_slang -G MAX=5 -G INIT=2 --top vtm_credit_cnt vtm_credit_cnt.sv vtm_credit_cnt_fv.sv
prep -top vtm_credit_cnt

[files]
../../rtl/common/vtm_credit_cnt.sv
vtm_credit_cnt_fv.sv
