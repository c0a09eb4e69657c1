// Job manager unit testbench files, after the design list and the checkers.
+incdir+dv/tests/jobmgr
dv/tests/jobmgr/tb_jobmgr_pkg.sv
dv/tests/jobmgr/jm_rd_model.sv
dv/tests/jobmgr/jm_tb_model.sv
dv/tests/jobmgr/jm_wr_model.sv
dv/tests/jobmgr/tb_jobmgr.sv
