rtl/pkg/vtm_pkg.sv
