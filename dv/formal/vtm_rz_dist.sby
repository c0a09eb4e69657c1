# Proof of vtm_rz_dist's lane and reorder credits (one engine, two record entries, two lanes of
# two credits, four reorder slots): k-induction (smtbmc yices) of vtm_rz_dist_fv; a cover run
# shows both lanes' FIFOs full and every reorder credit taken. Run by `make formal-dist`.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc yices

[script]
read_slang -G NUM_QR=1 -G REC_DEPTH=2 -G NUM_LANES=2 -G LANE_DEPTH=2 -G REORDER_DEPTH=4 --top vtm_rz_dist vtm_pkg.sv vtm_ram_1r1w.sv vtm_ram_1r1w_wm.sv vtm_fifo.sv vtm_fifo_ram.sv vtm_rr_arb.sv vtm_credit_cnt.sv vtm_rz_dist.sv vtm_rz_dist_fv.sv
prep -top vtm_rz_dist

[files]
../../rtl/pkg/vtm_pkg.sv
../../rtl/common/vtm_ram_1r1w.sv
../../rtl/common/vtm_ram_1r1w_wm.sv
../../rtl/common/vtm_fifo.sv
../../rtl/common/vtm_fifo_ram.sv
../../rtl/common/vtm_rr_arb.sv
../../rtl/common/vtm_credit_cnt.sv
../../rtl/dist/vtm_rz_dist.sv
vtm_rz_dist_fv.sv
