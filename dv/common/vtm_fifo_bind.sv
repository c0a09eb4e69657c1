// Binds vtm_fifo_chk into every vtm_fifo instance.
bind vtm_fifo vtm_fifo_chk #(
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
