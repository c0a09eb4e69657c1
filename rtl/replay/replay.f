rtl/replay/vtm_rep_pkg.sv
rtl/replay/vtm_rep_ms2d.sv
rtl/replay/vtm_rep_msre.sv
rtl/replay/vtm_rep_rot2d.sv
rtl/replay/vtm_rep_rotre.sv
rtl/replay/vtm_rep_turn_rp.sv
rtl/replay/vtm_rep_turn_pr.sv
rtl/replay/vtm_rep_ser.sv
rtl/replay/vtm_rep_im_pass.sv
rtl/replay/vtm_rep_re_pass.sv
rtl/replay/vtm_rep_zout.sv
rtl/replay/vtm_rep_obuf.sv
rtl/replay/vtm_rot_replay.sv
