// Binds vtm_lane_chk into every vtm_lane instance.
bind vtm_lane vtm_lane_chk #(
    .IN_DEPTH(IN_DEPTH)
) u_vtm_lane_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dist_lane_valid_i (dist_lane_valid_i),
    .dist_lane_data_i  (dist_lane_data_i),
    .lane_dist_credit_o(lane_dist_credit_o),
    .kill_mask_i       (kill_mask_i),
    .lane_rob_valid_o  (lane_rob_valid_o),
    .lane_rob_ready_i  (lane_rob_ready_i),
    .lane_rob_data_o   (lane_rob_data_o),
    .in_ready          (in_ready),
    .fifo_pop          (fifo_pop)
);
