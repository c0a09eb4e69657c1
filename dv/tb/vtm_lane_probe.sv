// vtm_lane_probe: bound into every vtm_lane; logs each output handshake toward the output
// reorder (the vector's LLR address and killed flag) with the lane's instance path into
// vtm_tb_probe_pkg. Observation only.
module vtm_lane_probe
  import vtm_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    // Lane output toward the output reorder
    input logic          lane_rob_valid_i,
    input logic          lane_rob_ready_i,
    input vtm_lane_out_t lane_rob_data_i
);
  string path;
  initial path = $sformatf("%m");

  always @(posedge clk_i) begin
    if (rst_ni && lane_rob_valid_i && lane_rob_ready_i)
      vtm_tb_probe_pkg::lane_out(path, longint'(lane_rob_data_i.tag.llr_addr),
                                 lane_rob_data_i.tag.killed);
  end
endmodule
