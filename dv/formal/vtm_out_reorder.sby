# Proof of vtm_out_reorder (two lanes, four slots): k-induction (smtbmc yices) of the properties
# and invariants of vtm_out_reorder_fv; a cover run shows two vectors
# leaving in consecutive cycles and a vector accepted ahead of its turn. Run by
# `make formal-reorder`.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -G NUM_LANES=2 -G DEPTH=4 --top vtm_out_reorder vtm_pkg.sv vtm_ram_1r1w.sv vtm_ram_1r1w_wm.sv vtm_fifo.sv vtm_rr_arb.sv vtm_out_reorder.sv vtm_out_reorder_fv.sv
prep -top vtm_out_reorder

[files]
../../rtl/pkg/vtm_pkg.sv
../../rtl/common/vtm_ram_1r1w.sv
../../rtl/common/vtm_ram_1r1w_wm.sv
../../rtl/common/vtm_fifo.sv
../../rtl/common/vtm_rr_arb.sv
../../rtl/reorder/vtm_out_reorder.sv
vtm_out_reorder_fv.sv
