rtl/replay/vtm_rep_pkg.sv
rtl/replay/vtm_rep_ser.sv
rtl/replay/vtm_rep_imdir.sv
rtl/replay/vtm_rep_redir.sv
rtl/replay/vtm_rep_rot2d.sv
rtl/replay/vtm_rep_rotre.sv
rtl/replay/vtm_rep_turn_rp.sv
rtl/replay/vtm_rep_turn_pr.sv
rtl/replay/vtm_rep_dly.sv
rtl/replay/vtm_rep_zfifo.sv
rtl/replay/vtm_rep_zcol.sv
rtl/replay/vtm_rep_pipe.sv
rtl/replay/vtm_rep_obuf.sv
rtl/replay/vtm_rot_replay.sv
