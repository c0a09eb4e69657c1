// R/z distributor unit testbench files, after the design list (rtl/vtm.f or a list of a copy),
// dv/common/common_chk.f and the distributor's bound checker.
+incdir+dv/tests/dist
dv/tests/dist/tb_dist_pkg.sv
dv/tests/dist/tb_dist.sv
