// Binds vtm_ram_1r1w_wm_chk into every vtm_ram_1r1w_wm instance.
bind vtm_ram_1r1w_wm vtm_ram_1r1w_wm_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_vtm_ram_1r1w_wm_chk (
    .clk_i  (clk_i),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wmask_i(wmask_i),
    .wdata_i(wdata_i),
    .re_i   (re_i),
    .raddr_i(raddr_i)
);
