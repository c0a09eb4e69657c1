// Binds vtm_dp_unit_chk into every vtm_dp_unit instance.
bind vtm_dp_unit vtm_dp_unit_chk #(
    .K_MAX   (K_MAX),
    .LIST_MAX(LIST_MAX)
) u_vtm_dp_unit_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .lvl_dp_ctx_valid_i(lvl_dp_ctx_valid_i),
    .lvl_dp_ctx_ready_o(lvl_dp_ctx_ready_o),
    .lvl_dp_ctx_i      (lvl_dp_ctx_i),
    .lvl_dp_kb_valid_i (lvl_dp_kb_valid_i),
    .lvl_dp_kb_ready_o (lvl_dp_kb_ready_o),
    .lvl_dp_kb_i       (lvl_dp_kb_i),
    .lvl_dp_dp_valid_i (lvl_dp_dp_valid_i),
    .lvl_dp_dp_ready_o (lvl_dp_dp_ready_o),
    .lvl_dp_dp_i       (lvl_dp_dp_i),
    .dp_llr_cdp_valid_o(dp_llr_cdp_valid_o),
    .dp_llr_cdp_ready_i(dp_llr_cdp_ready_i),
    .dp_llr_cdp_o      (dp_llr_cdp_o),
    .lst_valid         (lst_valid),
    .lst_ready         (lst_ready),
    .lst               (lst),
    .cdp_id1           (u_sort.ent_q[u_sort.rsel_q][1].id)
);
