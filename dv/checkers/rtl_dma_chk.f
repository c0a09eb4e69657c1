dv/checkers/vtm_rd_dma_chk.sv
dv/checkers/vtm_rd_dma_bind.sv
dv/checkers/vtm_wr_dma_chk.sv
dv/checkers/vtm_wr_dma_bind.sv
dv/checkers/vtm_out_reorder_chk.sv
dv/checkers/vtm_out_reorder_bind.sv
dv/checkers/vtm_rz_dist_chk.sv
dv/checkers/vtm_rz_dist_bind.sv
