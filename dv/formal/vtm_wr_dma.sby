# Bounded check of vtm_wr_dma's response counting (64-bit data): bounded model check (smtbmc
# yices) of vtm_wr_dma_fv for 14 cycles from reset: no counterexample of that length or
# shorter exists; longer ones are not excluded (step 15 did not finish within 800 s of the
# solver). The first retire of the tracked vector is reachable at step 13 (the cover run): the
# check covers one vector's path from rob_wr to retire, not a long history. Run by
# `make formal-wrdma`; the planted fault of a burst retired without its B (head_done without
# done_q in vtm_wr_burst_tab) fails p_retire_after_b at step 9.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 16
timeout 800

[engines]
smtbmc yices

[script]
read_slang -G AXI_DW=64 --top vtm_wr_dma vtm_pkg.sv vtm_wr_pkg.sv vtm_ram_1r1w.sv vtm_ram_1r1w_wm.sv vtm_fifo.sv vtm_skid.sv vtm_wr_align.sv vtm_wr_pack.sv vtm_wr_burst_tab.sv vtm_wr_dma.sv vtm_wr_dma_fv.sv
prep -top vtm_wr_dma

[files]
../../rtl/pkg/vtm_pkg.sv
../../rtl/wrdma/vtm_wr_pkg.sv
../../rtl/common/vtm_ram_1r1w.sv
../../rtl/common/vtm_ram_1r1w_wm.sv
../../rtl/common/vtm_fifo.sv
../../rtl/common/vtm_skid.sv
../../rtl/wrdma/vtm_wr_align.sv
../../rtl/wrdma/vtm_wr_pack.sv
../../rtl/wrdma/vtm_wr_burst_tab.sv
../../rtl/wrdma/vtm_wr_dma.sv
vtm_wr_dma_fv.sv
