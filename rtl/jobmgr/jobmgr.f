rtl/jobmgr/vtm_jm_pkg.sv
rtl/jobmgr/vtm_desc_check.sv
rtl/jobmgr/vtm_desc_fetch.sv
rtl/jobmgr/vtm_tile_gen.sv
rtl/jobmgr/vtm_jm_rec_alloc.sv
rtl/jobmgr/vtm_tile_disp.sv
rtl/jobmgr/vtm_status_arb.sv
rtl/jobmgr/vtm_jm_bw_bucket.sv
rtl/jobmgr/vtm_ring_ctrl.sv
rtl/jobmgr/vtm_job_mgr.sv
