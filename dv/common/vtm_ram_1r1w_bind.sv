// Binds vtm_ram_1r1w_chk into every vtm_ram_1r1w instance.
bind vtm_ram_1r1w vtm_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_vtm_ram_1r1w_chk (
    .clk_i  (clk_i),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wdata_i(wdata_i),
    .re_i   (re_i),
    .raddr_i(raddr_i)
);
