// tb_lane_if: the ports of one vtm_lane (doc/spec/detect.rst; unit ports of vtm_lane), driven and
// sampled by the lane testbench classes.
// Function: signal bundle only. The driver writes dist_lane_* and kill_mask with nonblocking
//   assignments right after a rising edge; the monitor samples on the rising edge.
// Handshakes: dist_lane_valid is credit-based (one pulse per vector, no ready); lane_dist_credit
//   is a pulse; lane_rob_* is valid/ready.
interface tb_lane_if (
    input logic clk,
    input logic rst_n
);
  import vtm_pkg::*;

  logic          dist_lane_valid;
  vtm_lane_in_t  dist_lane_data;
  logic          lane_dist_credit;
  vtm_ctx_mask_t kill_mask;
  logic          lane_rob_valid;
  logic          lane_rob_ready;
  vtm_lane_out_t lane_rob_data;
endinterface
