// tb_lane_kb_mon: testbench monitor bound to the ports of every vtm_kb_level of the lane
//   (tb_lane_kb_bind.sv). It observes only, and reads no signal inside the stage.
// Function: on every transfer of the stage's K-Best path output (dn_kb_valid_o and
//   dn_kb_ready_i; from the last stage it feeds the last-level/LLR unit) appends the path to
//   tb_lane_pkg::kb_obs[ST], and on every transfer of its discarded-path output to the DP unit
//   (lvl_dp_dp_valid_o and lvl_dp_dp_ready_i) appends the path to tb_lane_pkg::dp_obs[ST];
//   the path scoreboard (lane_path_sb) takes them from there. At time 0 it counts itself in
//   tb_lane_pkg::kb_mons, so that the test can tell that every stage is observed.
// Latency: none (monitor).
// Handshakes: observes the two valid/ready outputs; paths are sampled at the rising edge.
module tb_lane_kb_mon
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned ST = 0
) (
    input logic         clk_i,
    input logic         rst_ni,
    // K-Best paths of the stage's level to the next stage (or the last-level/LLR unit)
    input logic         dn_kb_valid_i,
    input logic         dn_kb_ready_i,
    input vtm_lane_kb_t dn_kb_i,
    // Discarded paths of the stage's level to the DP unit
    input logic         dp_valid_i,
    input logic         dp_ready_i,
    input vtm_lane_dp_t dp_i
);
  if (ST >= KB_STAGES) begin : gen_st_check
    $error("tb_lane_kb_mon: ST must be below KB_STAGES");
  end

  initial tb_lane_pkg::kb_mons++;

  always @(posedge clk_i) begin
    if (rst_ni && dn_kb_valid_i && dn_kb_ready_i) tb_lane_pkg::kb_obs[ST].push_back(dn_kb_i);
    if (rst_ni && dp_valid_i && dp_ready_i) tb_lane_pkg::dp_obs[ST].push_back(dp_i);
  end
endmodule
