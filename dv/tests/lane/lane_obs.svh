// lane_obs: one vector as the monitor saw it leave the lane: the output word, the survivor list
// beside it, the cycles of its input FIFO pop and of its output, and what the monitor saw of
// its chosen DPs at the DP unit's output (count, transfers, and adjacent equal PEDs).
class lane_obs;
  vtm_lane_out_t o;
  vtm_llr_surv_t surv;
  longint unsigned pop_cycle;
  longint unsigned out_cycle;
  bit pop_known;  // a FIFO pop was recorded for this output
  int unsigned n_cdp;
  int unsigned n_cdp_xfers;  // transfers (cycles) of its chosen-DP list at the DP unit's output
  int unsigned cdp_ties;
endclass
