// QR engine unit testbench files, after the design list (rtl/vtm.f or a list of a copy),
// dv/common/common_chk.f and the engine's checker where there is one.
+incdir+dv/tests/qr
dv/tests/qr/tb_qr_if.sv
dv/tests/qr/tb_qr_pkg.sv
dv/tests/qr/tb_qr.sv
