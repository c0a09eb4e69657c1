// Binds vtm_fifo_chk (the port rules, as for vtm_fifo) and vtm_fifo_ram_chk (the inside) into
// every vtm_fifo_ram instance.
bind vtm_fifo_ram vtm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_vtm_fifo_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
);

bind vtm_fifo_ram vtm_fifo_ram_chk #(
    .DEPTH(DEPTH)
) u_vtm_fifo_ram_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .count_o     (count_o),
    .head_valid_q(head_valid_q),
    .next_valid_q(next_valid_q),
    .rd_valid_q  (rd_valid_q),
    .ram_count_q (ram_count_q),
    .ram_we      (ram_we),
    .ram_re      (ram_re),
    .wr_ptr_q    (wr_ptr_q),
    .rd_ptr_q    (rd_ptr_q)
);
