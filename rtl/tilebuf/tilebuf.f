rtl/tilebuf/vtm_tb_beat_wr.sv
rtl/tilebuf/vtm_tb_slot_ctrl.sv
rtl/tilebuf/vtm_tb_rd_sched.sv
rtl/tilebuf/vtm_tb_rep_rd.sv
rtl/tilebuf/vtm_tile_buf.sv
