rtl/regs/vtm_regs_pkg.sv
rtl/regs/vtm_regs.sv
