// Binds vtm_pipe_reg_chk into every vtm_pipe_reg instance.
bind vtm_pipe_reg vtm_pipe_reg_chk #(
    .WIDTH(WIDTH)
) u_vtm_pipe_reg_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);
