// Binds vtm_rot_replay_chk into every vtm_rot_replay instance (ports, and the internal issue
// of a vector into the pipeline with its header), and vtm_rot_replay_pipe_chk into every
// vtm_rep_pipe (issue grid, shared processors, z row stores).
bind vtm_rot_replay vtm_rot_replay_chk #(
    .REC_DEPTH (REC_DEPTH),
    .OBUF_DEPTH(ObufDepth)
) u_vtm_rot_replay_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .qr_rep_valid_i  (qr_rep_valid_i),
    .qr_rep_ready_o  (qr_rep_ready_o),
    .qr_rep_rec_i    (qr_rep_rec_i),
    .qr_rep_hdr_i    (qr_rep_hdr_i),
    .tb_rep_valid_i  (tb_rep_valid_i),
    .tb_rep_ready_o  (tb_rep_ready_o),
    .tb_rep_data_i   (tb_rep_data_i),
    .rep_dist_valid_o(rep_dist_valid_o),
    .rep_dist_ready_i(rep_dist_ready_i),
    .rep_dist_data_o (rep_dist_data_o),
    .issue_i         (issue),
    .issue_rec_i     (in_q.hdr.rec),
    .issue_gen_i     (in_q.hdr.rec_gen)
);

// The pipeline: issue grid, the shared processors' inputs, the z stage's row stores.
bind vtm_rep_pipe vtm_rot_replay_pipe_chk u_vtm_rot_replay_pipe_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .issue_i (issue_i),
    .done_i  (done_o),
    .pr_src_i({db_valid, ta_valid}),
    .pb_src_i({dd_valid, tb0_valid}),
    .pc_src_i({dc_valid, tb1_valid}),
    .fin_i   ({fin3_valid, fin2_valid, fin1_valid, fin0_valid})
);
