// Binds vtm_kb_nc_chk into every vtm_kb_nc instance.
bind vtm_kb_nc vtm_kb_nc_chk #(
    .K_MAX(K_MAX),
    .NIN  (NIN),
    .PW   (PW),
    .CW   (CW),
    .NSL  (NSL)
) u_vtm_kb_nc_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (start_i),
    .list_q   (list_q),
    .n_q      (n_q),
    .pl_q     (pl_q),
    .hd_q     (hd_q),
    .run_q    (run_q),
    .ho_q     (ho_q),
    .ann      (ann),
    .last     (last),
    .ann_cnt_q(ann_cnt_q),
    .k_q      (k_q),
    .mrg_v    (mrg_v),
    .mrg_pos  (mrg_pos),
    .n_merged (n_merged),
    .hd_l1    (hd_l1),
    .wr_valid (wr_valid),
    .wr_slot  (wr_slot)
);
