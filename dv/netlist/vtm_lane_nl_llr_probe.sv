// vtm_lane_nl_llr_probe: the observation points of the LLR unit in the lane's netlist
//   simulation (dv/netlist/vtm_lane.sv instantiates it as u_llr), under the port names of
//   vtm_llr_unit, so that tb_lane reads u_dut.u_llr.<port> as it does in the RTL.
// Function: none; inputs only, read by hierarchical reference from the testbench top.
// Latency: none.
// Handshakes: the chosen-DP valid/ready pair is observed, not driven.
module vtm_lane_nl_llr_probe
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;
(
    // Final survivor list of the LLR unit
    input vtm_llr_surv_t llr_cap_surv_o,
    // Chosen DPs from the DP unit to the LLR unit
    input logic          dp_llr_cdp_valid_i,
    input logic          dp_llr_cdp_ready_o,
    input vtm_lane_cdp_t dp_llr_cdp_i
);
endmodule
