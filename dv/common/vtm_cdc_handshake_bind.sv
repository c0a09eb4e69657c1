// Binds vtm_cdc_handshake_chk into every vtm_cdc_handshake instance.
bind vtm_cdc_handshake vtm_cdc_handshake_chk #(
    .WIDTH(WIDTH)
) u_vtm_cdc_handshake_chk (
    .src_clk_i  (src_clk_i),
    .src_rst_ni (src_rst_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_data_i (src_data_i),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (dst_rst_ni),
    .dst_valid_o(dst_valid_o),
    .dst_data_o (dst_data_o)
);
