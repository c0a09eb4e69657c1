// Top-level testbench: interfaces, probe interfaces and the probe packages, environment package,
// tests, top-level checkers, the lane probe and their binds, probe modules and their binds,
// testbench top. Paths from the repository root.
+incdir+dv/tb
+incdir+dv/tests/top
dv/tb/vtm_ctl_if.sv
dv/tb/vtm_axi_if.sv
dv/tb/vtm_apb_if.sv
dv/tb/vtm_irq_if.sv
dv/tb/vtm_top_probe_if.sv
dv/tb/vtm_rep_probe_if.sv
dv/tb/vtm_probe_pkg.sv
dv/tb/vtm_tb_probe_pkg.sv
dv/tb/vtm_tb_pkg.sv
dv/tests/top/vtm_top_tests_pkg.sv
dv/checkers/vtm_top_cg_chk.sv
dv/checkers/vtm_top_axi_chk.sv
dv/checkers/vtm_top_apb_chk.sv
dv/tb/vtm_lane_probe.sv
dv/tb/vtm_top_bind.sv
dv/tb/vtm_top_probe.sv
dv/tb/vtm_rep_probe.sv
dv/tb/vtm_jm_probe.sv
dv/tb/vtm_probe_bind.sv
dv/tb/vtm_top_tb.sv
