// Binds vtm_ram_1p_chk into every vtm_ram_1p instance.
bind vtm_ram_1p vtm_ram_1p_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_vtm_ram_1p_chk (
    .clk_i  (clk_i),
    .req_i  (req_i),
    .we_i   (we_i),
    .addr_i (addr_i),
    .wdata_i(wdata_i)
);
