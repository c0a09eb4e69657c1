// Binds vtm_sync_2ff_chk into every vtm_sync_2ff instance.
bind vtm_sync_2ff vtm_sync_2ff_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_vtm_sync_2ff_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (d_i),
    .q_o   (q_o)
);
