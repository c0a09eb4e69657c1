// Binds vtm_rz_dist_chk into every vtm_rz_dist instance.
bind vtm_rz_dist vtm_rz_dist_chk #(
    .NUM_QR       (NUM_QR),
    .REC_DEPTH    (REC_DEPTH),
    .NUM_LANES    (NUM_LANES),
    .LANE_DEPTH   (LANE_DEPTH),
    .REORDER_DEPTH(REORDER_DEPTH)
) u_vtm_rz_dist_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .jm_dist_order_valid_i   (jm_dist_order_valid_i),
    .jm_dist_order_ready_o   (jm_dist_order_ready_o),
    .jm_dist_order_i         (jm_dist_order_i),
    .qr_dist_valid_i         (qr_dist_valid_i),
    .qr_dist_ready_o         (qr_dist_ready_o),
    .qr_dist_data_i          (qr_dist_data_i),
    .rep_dist_valid_i        (rep_dist_valid_i),
    .rep_dist_ready_o        (rep_dist_ready_o),
    .rep_dist_data_i         (rep_dist_data_i),
    .dist_jm_rec_free_valid_o(dist_jm_rec_free_valid_o),
    .dist_jm_rec_free_o      (dist_jm_rec_free_o),
    .rob_dist_free_i         (rob_dist_free_i),
    .dist_lane_valid_o       (dist_lane_valid_o),
    .dist_lane_data_o        (dist_lane_data_o),
    .lane_dist_credit_i      (lane_dist_credit_i),
    .ord_valid               (ord_valid),
    .ord                     (ord),
    .ord_pop                 (ord_pop),
    .sent_now                (send),
    .sent_is_y               (sel_is_y),
    .sent_engine             (sel_engine),
    .sent_last               (sel.last),
    .sent_hdr                (sel.hdr)
);
