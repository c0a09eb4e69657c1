// Binds vtm_credit_cnt_chk into every vtm_credit_cnt instance.
bind vtm_credit_cnt vtm_credit_cnt_chk #(
    .MAX (MAX),
    .INIT(INIT)
) u_vtm_credit_cnt_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (take_i),
    .give_i (give_i),
    .avail_o(avail_o),
    .count_o(count_o)
);
