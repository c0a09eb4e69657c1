// vtm_lane (netlist simulation): the lane's name, parameters and ports around its gate-level
//   netlist vtm_lane_gates (make netlist-lane, written by dv/scripts/vtm_netlist.py from the
//   RTL of rtl/lane), so that tb_lane and the lane's checker use it unchanged.
// Function: the netlist has no parameters; it was synthesized with K_MAX, MOD_MAX and IN_DEPTH
//   set to `VTM_NETLIST_LANE_K_MAX, `VTM_NETLIST_LANE_MOD_MAX and `VTM_NETLIST_LANE_IN_DEPTH
//   (defines the build sets), and an instance asking for other values stops the elaboration.
//   The points tb_lane and vtm_lane_chk observe inside the lane (the FIFO pop, the vector number
//   vid_q, the first stage's ready, the survivor list and the chosen-DP port of the LLR unit)
//   are output ports of the netlist (nl_*); they appear here under their RTL names, the LLR
//   unit's in the probe instance u_llr. All unit ports pass straight through.
// Latency: that of the netlist (the RTL's, when the two agree).
// Handshakes: dist_lane credit based, lane_rob valid/ready, as the RTL.
module vtm_lane
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;
#(
    parameter int unsigned K_MAX    = 16,
    parameter vtm_mod_e    MOD_MAX  = MOD_QAM256,
    parameter int unsigned IN_DEPTH = 2
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Vectors from the distributor, credit based
    input  logic          dist_lane_valid_i,
    input  vtm_lane_in_t  dist_lane_data_i,
    output logic          lane_dist_credit_o,
    // Kill mask of the job contexts
    input  vtm_ctx_mask_t kill_mask_i,
    // LLRs to the output reorder
    output logic          lane_rob_valid_o,
    input  logic          lane_rob_ready_i,
    output vtm_lane_out_t lane_rob_data_o,
    // Final survivor list of the output vector, valid with lane_rob_valid_o (capture)
    output vtm_llr_surv_t lane_cap_surv_o,
    // Status for the debug counters
    output logic          lane_dbg_starved_o,
    output logic          lane_dbg_dp_hold_o
);

  localparam int unsigned NetlistKMax = `VTM_NETLIST_LANE_K_MAX;
  localparam vtm_mod_e NetlistModMax = vtm_mod_e'(`VTM_NETLIST_LANE_MOD_MAX);
  localparam int unsigned NetlistInDepth = `VTM_NETLIST_LANE_IN_DEPTH;

  if ((K_MAX != NetlistKMax) || (MOD_MAX != NetlistModMax) || (IN_DEPTH != NetlistInDepth))
  begin : gen_param_check
    // At elaboration (a warning only under -Wno-fatal) and again at time 0, which stops
    // the run: a test never passes on a netlist of other parameters.
    $fatal(
        1,
        "vtm_lane: netlist synthesized for K_MAX %0d, MOD_MAX %0d, IN_DEPTH %0d",
        NetlistKMax,
        int'(NetlistModMax),
        NetlistInDepth
    );
    initial
      $fatal(
          1,
          "vtm_lane: netlist synthesized for K_MAX %0d, MOD_MAX %0d, IN_DEPTH %0d",
          NetlistKMax,
          int'(NetlistModMax),
          NetlistInDepth
      );
  end

  // Observation points, under their names in the RTL.
  logic                      fifo_pop;
  logic          [VID_W-1:0] vid_q;
  logic                      in_ready;
  vtm_llr_surv_t             llr_cap_surv;
  logic                      cdp_valid;
  logic                      cdp_ready;
  vtm_lane_cdp_t             cdp;

  vtm_lane_gates u_gates (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dist_lane_valid_i (dist_lane_valid_i),
      .dist_lane_data_i  (dist_lane_data_i),
      .lane_dist_credit_o(lane_dist_credit_o),
      .kill_mask_i       (kill_mask_i),
      .lane_rob_valid_o  (lane_rob_valid_o),
      .lane_rob_ready_i  (lane_rob_ready_i),
      .lane_rob_data_o   (lane_rob_data_o),
      .lane_cap_surv_o   (lane_cap_surv_o),
      .lane_dbg_starved_o(lane_dbg_starved_o),
      .lane_dbg_dp_hold_o(lane_dbg_dp_hold_o),
      .nl_fifo_pop       (fifo_pop),
      .nl_vid_q          (vid_q),
      .nl_in_ready       (in_ready),
      .nl_llr_cap_surv   (llr_cap_surv),
      .nl_cdp_valid      (cdp_valid),
      .nl_cdp_ready      (cdp_ready),
      .nl_cdp            (cdp)
  );

  vtm_lane_nl_llr_probe u_llr (
      .llr_cap_surv_o    (llr_cap_surv),
      .dp_llr_cdp_valid_i(cdp_valid),
      .dp_llr_cdp_ready_o(cdp_ready),
      .dp_llr_cdp_i      (cdp)
  );

endmodule
