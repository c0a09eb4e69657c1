// Binds vtm_wrr_arb_chk into every vtm_wrr_arb instance.
bind vtm_wrr_arb vtm_wrr_arb_chk #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_vtm_wrr_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .weight_i   (weight_i),
    .grant_o    (grant_o),
    .grant_idx_o(grant_idx_o),
    .advance_i  (advance_i)
);
