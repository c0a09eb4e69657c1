// Write DMA unit testbench files, after the design list (dv/tests/wrdma/tb_wrdma_rtl.f or a
// list of a copy), dv/common/common_chk.f and the write DMA's checker and bind file. The
// random source and the message counter are the top-level environment's (dv/tb).
+incdir+dv/tb
+incdir+dv/tests/wrdma
dv/tests/wrdma/tb_wrdma_if.sv
dv/tests/wrdma/tb_wrdma_pkg.sv
dv/tests/wrdma/tb_wrdma.sv
