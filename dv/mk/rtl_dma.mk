# Read DMA, write DMA, output reorder and R/z distributor: lint and elaboration tops (default
# parameters: the macro-cell configuration). Their bound checkers are listed in
# dv/checkers/rtl_dma_chk.f for the testbenches that include them.
LINT_TOPS += vtm_rd_dma vtm_wr_dma vtm_out_reorder vtm_rz_dist
ELAB_TOPS += vtm_rd_dma vtm_wr_dma vtm_out_reorder vtm_rz_dist
