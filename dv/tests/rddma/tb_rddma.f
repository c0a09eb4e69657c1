// Read DMA unit testbench files, after the design list (rtl/vtm.f or a list of a copy),
// dv/common/common_chk.f and the read DMA's bound checker.
+incdir+dv/tests/rddma
dv/tests/rddma/tb_rddma_if.sv
dv/tests/rddma/tb_rddma_pkg.sv
dv/tests/rddma/tb_rddma.sv
