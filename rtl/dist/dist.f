rtl/dist/vtm_rz_dist.sv
