// vtm_rep_probe_if: the rotation replay's side of the distributor (vtm_rz_dist ports), driven
// by the bound probe module vtm_rep_probe: replay output vectors per engine and the record-entry
// free pulses toward the job manager. Reached through vtm_probe_pkg::rep_vif. Sample mid-cycle.
interface vtm_rep_probe_if
  import vtm_pkg::*;
(
    input logic clk_i
);
  logic                         rst_n;
  // Rotation replays -> distributor (z is not exported)
  logic          [QR_LIMIT-1:0] rep_dist_valid;
  logic          [QR_LIMIT-1:0] rep_dist_ready;
  vtm_tile_hdr_t [QR_LIMIT-1:0] rep_dist_hdr;
  logic          [QR_LIMIT-1:0] rep_dist_last;
  // Distributor -> job manager: record entry free, a single-cycle pulse
  logic                         rec_free_valid;
  vtm_rec_free_t                rec_free;
endinterface
