rtl/rddma/vtm_rd_pkg.sv
rtl/rddma/vtm_rd_split.sv
rtl/rddma/vtm_rd_resp.sv
rtl/rddma/vtm_rd_dma.sv
