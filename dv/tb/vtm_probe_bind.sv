// Binds the top-level test probes: vtm_top_probe into every vtm_top instance and, where the
// design has the rotation replay (VTM_TB_REPLAY, set by dv/mk/dv_top.mk when the design file
// list names vtm_rot_replay.sv), vtm_rep_probe into vtm_rz_dist and vtm_jm_probe into
// vtm_job_mgr, by the units' port and parameter names.
bind vtm_top vtm_top_probe #(
    .NUM_QR   (NUM_QR),
    .NUM_LANES(NUM_LANES),
    .NUM_RINGS(NUM_RINGS)
) u_vtm_top_probe (
    .clk_i               (clk_i),
    .rst_ni              (core_rst_n),
    .jm_tb_cmd_valid_i   (jm_tb_cmd_valid),
    .jm_tb_cmd_ready_i   (jm_tb_cmd_ready),
    .jm_tb_cmd_i         (jm_tb_cmd),
    .tb_qr_valid_i       (tb_qr_valid),
    .tb_qr_ready_i       (tb_qr_ready),
    .tb_qr_data_i        (tb_qr_data),
    .qr_dist_valid_i     (qr_dist_valid),
    .qr_dist_ready_i     (qr_dist_ready),
    .qr_dist_data_i      (qr_dist_data),
    .dist_lane_valid_i   (dist_lane_valid),
    .dist_lane_data_i    (dist_lane_data),
    .lane_rob_valid_i    (lane_rob_valid),
    .lane_rob_ready_i    (lane_rob_ready),
    .lane_rob_data_i     (lane_rob_data),
    .rob_dist_free_i     (rob_dist_free),
    .rob_wr_valid_i      (rob_wr_valid),
    .rob_wr_ready_i      (rob_wr_ready),
    .rob_wr_vec_i        (rob_wr_vec),
    .wr_jm_retire_valid_i(wr_jm_retire_valid),
    .wr_jm_retire_i      (wr_jm_retire),
    .kill_mask_i         (jm_kill_mask),
    .ring_cmd_i          (regs_jm_ring_cmd),
    .ring_stat_i         (jm_regs_ring_stat)
);

`ifdef VTM_TB_REPLAY
bind vtm_rz_dist vtm_rep_probe #(
    .NUM_QR(NUM_QR)
) u_vtm_rep_probe (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rep_dist_valid_i(rep_dist_valid_i),
    .rep_dist_ready_i(rep_dist_ready_o),
    .rep_dist_data_i (rep_dist_data_i),
    .rec_free_valid_i(dist_jm_rec_free_valid_o),
    .rec_free_i      (dist_jm_rec_free_o)
);

bind vtm_job_mgr vtm_jm_probe #(.REC_DEPTH(REC_DEPTH)) u_vtm_jm_probe (.clk_i(clk_i));
`endif
