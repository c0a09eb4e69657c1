// Binds the testbench's path monitor tb_lane_kb_mon to the ports of every vtm_kb_level
// (observes only; no signal inside the stage).
bind vtm_kb_level tb_lane_kb_mon #(
    .ST(ST)
) u_tb_lane_kb_mon (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dn_kb_valid_i(dn_kb_valid_o),
    .dn_kb_ready_i(dn_kb_ready_i),
    .dn_kb_i      (dn_kb_o),
    .dp_valid_i   (lvl_dp_dp_valid_o),
    .dp_ready_i   (lvl_dp_dp_ready_i),
    .dp_i         (lvl_dp_dp_o)
);
