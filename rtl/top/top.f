rtl/top/vtm_top.sv
rtl/top/vtm_top_macro.sv
rtl/top/vtm_top_testchip.sv
