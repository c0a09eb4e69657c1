// Binds the testbench's tie counter tb_lane_tie_mon into every vtm_kb_sorter (observes only).
bind vtm_kb_sorter tb_lane_tie_mon #(
    .LEN(LEN),
    .CW (CW)
) u_tb_lane_tie_mon (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .in_ent_i  (in_ent_i),
    .list_q    (list_q),
    .n_a_q     (n_a_q),
    .n_b_q     (n_b_q),
    .a_done_q  (a_done_q)
);
