// tb_lane_if: the ports of one vtm_lane (doc/spec/detect.rst; unit ports of vtm_lane) and the
// internal points the testbench observes, driven and sampled by the lane testbench classes.
// Function: signal bundle only. The driver writes dist_lane_* and kill_mask with nonblocking
//   assignments right after a rising edge; the monitor samples on the rising edge. fifo_pop and
//   fifo_vid (the input FIFO pop, where the latency of the specification starts, and the
//   lane-local number the lane gives the popped vector), surv (the survivor list, valid with
//   lane_rob_valid) and cdp_* (the chosen DPs from the DP unit to the LLR unit) are taken from
//   inside the lane by tb_lane; they are observed, never driven into the design.
// Handshakes: dist_lane_valid is credit-based (one pulse per vector, no ready); lane_dist_credit
//   is a pulse; lane_rob_* and cdp_* are valid/ready.
interface tb_lane_if (
    input logic clk,
    input logic rst_n
);
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;

  logic                      dist_lane_valid;
  vtm_lane_in_t              dist_lane_data;
  logic                      lane_dist_credit;
  vtm_ctx_mask_t             kill_mask;
  logic                      lane_rob_valid;
  logic                      lane_rob_ready;
  vtm_lane_out_t             lane_rob_data;
  // Observed inside the lane.
  logic                      fifo_pop;
  logic          [VID_W-1:0] fifo_vid;
  vtm_llr_surv_t             surv;
  logic                      cdp_valid;
  logic                      cdp_ready;
  vtm_lane_cdp_t             cdp;
endinterface
