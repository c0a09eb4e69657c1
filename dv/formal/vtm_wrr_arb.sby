# Proof of vtm_wrr_arb (k-induction, smtbmc): 3 requesters with 2-bit weights, 4 with 2-bit and
# 8 with 4-bit (the ring arbiter of the job manager), each with weights free in every cycle and
# with fixed weights (_fixed: one free value for the whole run; for 3 and 4 requesters also the
# bound of the wait by the sum of the weights); a cover run with fixed weights.
# Run by `make formal-wrr-arb`.
[tasks]
n3w2 prove
n3w2_fixed prove
n4w2 prove
n4w2_fixed prove
n8w4 prove
n8w4_fixed prove
cover_n3w2 cover

[options]
prove: mode prove
prove: depth 4
timeout 170
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
n3w2: read_slang -G N=3 -G WEIGHT_W=2 -f wrr.f
n3w2_fixed: read_slang -D WRR_FV_FIXED -D WRR_FV_SUM -G N=3 -G WEIGHT_W=2 -f wrr.f
n4w2: read_slang -G N=4 -G WEIGHT_W=2 -f wrr.f
n4w2_fixed: read_slang -D WRR_FV_FIXED -D WRR_FV_SUM -G N=4 -G WEIGHT_W=2 -f wrr.f
n8w4: read_slang -G N=8 -G WEIGHT_W=4 -f wrr.f
n8w4_fixed: read_slang -D WRR_FV_FIXED -G N=8 -G WEIGHT_W=4 -f wrr.f
cover_n3w2: read_slang -D WRR_FV_FIXED -D WRR_FV_SUM -G N=3 -G WEIGHT_W=2 -f wrr.f
prep -top vtm_wrr_arb

[file wrr.f]
--top vtm_wrr_arb
vtm_wrr_arb.sv
vtm_wrr_arb_fv.sv

[files]
../../rtl/common/vtm_wrr_arb.sv
vtm_wrr_arb_fv.sv
