rtl/top/vtm_cg_ctrl.sv
rtl/top/vtm_top.sv
rtl/top/vtm_top_macro.sv
rtl/top/vtm_top_testchip.sv
