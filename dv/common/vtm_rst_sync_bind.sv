// Binds vtm_rst_sync_chk into every vtm_rst_sync instance.
bind vtm_rst_sync vtm_rst_sync_chk u_vtm_rst_sync_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_no)
);
