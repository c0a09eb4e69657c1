// Binds the observation probe of the top-level tests into every vtm_top instance (the
// testbench has one).
bind vtm_top vtm_top_probe #(
    .NUM_QR   (NUM_QR),
    .NUM_LANES(NUM_LANES)
) u_vtm_top_probe (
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
    .rob_dist_free_i     (rob_dist_free),
    .lane_rob_valid_i    (lane_rob_valid),
    .lane_rob_ready_i    (lane_rob_ready),
    .lane_rob_data_i     (lane_rob_data),
    .rob_wr_valid_i      (rob_wr_valid),
    .rob_wr_ready_i      (rob_wr_ready),
    .rob_wr_vec_i        (rob_wr_vec),
    .wr_jm_retire_valid_i(wr_jm_retire_valid),
    .wr_jm_retire_i      (wr_jm_retire),
    .jm_kill_mask_i      (jm_kill_mask)
);
