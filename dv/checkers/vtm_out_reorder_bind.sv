// Binds vtm_out_reorder_chk into every vtm_out_reorder instance.
bind vtm_out_reorder vtm_out_reorder_chk #(
    .NUM_LANES(NUM_LANES),
    .DEPTH    (DEPTH)
) u_vtm_out_reorder_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lane_rob_valid_i(lane_rob_valid_i),
    .lane_rob_ready_o(lane_rob_ready_o),
    .lane_rob_data_i (lane_rob_data_i),
    .rob_wr_valid_o  (rob_wr_valid_o),
    .rob_wr_ready_i  (rob_wr_ready_i),
    .rob_wr_vec_o    (rob_wr_vec_o),
    .rob_dist_free_o (rob_dist_free_o),
    .wr_valid        (wr_valid_q),
    .wr_slot         (wr_slot_q),
    .slot_valid      (slot_valid_q),
    .out_push        (rd_inflight_q),
    .out_in_ready    (out_in_ready),
    .head            (head_q),
    .rd_go           (rd_go),
    .ent_valid       (ent_valid_q),
    .ent_grant       (arb_grant)
);
