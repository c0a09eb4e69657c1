// Binds vtm_kb_sorter_chk into every vtm_kb_sorter instance.
bind vtm_kb_sorter vtm_kb_sorter_chk #(
    .K_MAX  (K_MAX),
    .PAIR_PL(PAIR_PL),
    .LEN    (LEN),
    .CW     (CW)
) u_vtm_kb_sorter_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready_o),
    .in_ent_i    (in_ent_i),
    .pair_valid_o(pair_valid_o),
    .pair_o      (pair_o),
    .pair_two_o  (pair_two_o),
    .pair_last_o (pair_last_o),
    .pair_take_i (pair_take_i),
    .pair_slot_o (pair_slot_o),
    .tab_o       (tab_o),
    .hd_pl_o     (hd_pl_o),
    .list_q      (list_q),
    .free_q      (free_q),
    .alloc       (alloc),
    .in_slot     (in_key.slot),
    .ins         (ins),
    .n_a_q       (n_a_q),
    .n_b_q       (n_b_q)
);
