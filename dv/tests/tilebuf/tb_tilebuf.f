// Tile buffer unit testbench files, after the design list (rtl/vtm.f or a list of a copy),
// dv/common/common_chk.f and the tile buffer's checker.
+incdir+dv/tests/tilebuf
dv/tests/tilebuf/tb_tilebuf_if.sv
dv/tests/tilebuf/tb_tilebuf_pkg.sv
dv/tests/tilebuf/tb_tilebuf.sv
