rtl/wrdma/vtm_wr_pkg.sv
rtl/wrdma/vtm_wr_align.sv
rtl/wrdma/vtm_wr_pack.sv
rtl/wrdma/vtm_wr_burst_tab.sv
rtl/wrdma/vtm_wr_dma.sv
