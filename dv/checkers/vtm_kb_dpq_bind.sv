// Binds vtm_kb_dpq_chk into every vtm_kb_dpq instance (the DP store of each level stage).
bind vtm_kb_dpq vtm_kb_dpq_chk #(
    .K_MAX   (K_MAX),
    .LAYER_LO(LAYER_LO),
    .SLOTS   (SLOTS)
) u_vtm_kb_dpq_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .load_i      (load_i),
    .load_vid_i  (load_vid_i),
    .load_level_i(load_level_i),
    .load_ent_i  (load_ent_i),
    .load_tab_i  (load_tab_i),
    .load_cnt_i  (load_cnt_i),
    .free_o      (free_o),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_o       (out_o),
    .left        (left_q),
    .sel_slot    (ent_q[0].slot)
);
