// Register-file and APB-crossing unit testbench files, after the design list (rtl/vtm.f or a
// list of a copy), dv/common/common_chk.f and the two units' bound checkers.
+incdir+dv/tests/regs
dv/tests/regs/tb_regs_pkg.sv
dv/tests/regs/tb_regs.sv
