// Binds vtm_rr_arb_chk into every vtm_rr_arb instance.
bind vtm_rr_arb vtm_rr_arb_chk #(
    .N(N)
) u_vtm_rr_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .grant_o    (grant_o),
    .grant_idx_o(grant_idx_o),
    .advance_i  (advance_i)
);
