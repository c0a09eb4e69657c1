rtl/reorder/vtm_out_reorder.sv
