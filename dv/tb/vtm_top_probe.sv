// vtm_top_probe: bound into vtm_top (vtm_top_probe_bind.sv); copies the internal handshakes the
// top-level tests observe into a vtm_top_probe_if and publishes its handle in
// vtm_top_probe_pkg::vif. Only observes: no output into the design. Entries above NUM_QR or
// NUM_LANES are driven 0.
module vtm_top_probe
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4
) (
    // Job manager to tile buffers
    input logic          [   NUM_QR-1:0] jm_tb_cmd_valid_i,
    input logic          [   NUM_QR-1:0] jm_tb_cmd_ready_i,
    input vtm_tile_cmd_t                 jm_tb_cmd_i,
    // Tile buffers to QR engines
    input logic          [   NUM_QR-1:0] tb_qr_valid_i,
    input logic          [   NUM_QR-1:0] tb_qr_ready_i,
    input vtm_qr_in_t    [   NUM_QR-1:0] tb_qr_data_i,
    // QR engines to the distributor
    input logic          [   NUM_QR-1:0] qr_dist_valid_i,
    input logic          [   NUM_QR-1:0] qr_dist_ready_i,
    input vtm_qr_vec_t   [   NUM_QR-1:0] qr_dist_data_i,
    // Distributor to lanes
    input logic          [NUM_LANES-1:0] dist_lane_valid_i,
    input vtm_lane_in_t                  dist_lane_data_i,
    input logic                          rob_dist_free_i,
    // Lanes to the reorder buffer
    input logic          [NUM_LANES-1:0] lane_rob_valid_i,
    input logic          [NUM_LANES-1:0] lane_rob_ready_i,
    input vtm_lane_out_t [NUM_LANES-1:0] lane_rob_data_i,
    // Reorder buffer to the write DMA
    input logic                          rob_wr_valid_i,
    input logic                          rob_wr_ready_i,
    input vtm_wr_vec_t                   rob_wr_vec_i,
    // Retire pulses, kill mask
    input logic                          wr_jm_retire_valid_i,
    input vtm_retire_t                   wr_jm_retire_i,
    input vtm_ctx_mask_t                 jm_kill_mask_i
);

  vtm_top_probe_if u_if ();

  always_comb begin
    u_if.jm_tb_cmd_valid = '0;
    u_if.jm_tb_cmd_ready = '0;
    u_if.tb_qr_valid     = '0;
    u_if.tb_qr_ready     = '0;
    u_if.tb_qr_data      = '0;
    u_if.qr_dist_valid   = '0;
    u_if.qr_dist_ready   = '0;
    u_if.qr_dist_data    = '0;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      u_if.jm_tb_cmd_valid[e] = jm_tb_cmd_valid_i[e];
      u_if.jm_tb_cmd_ready[e] = jm_tb_cmd_ready_i[e];
      u_if.tb_qr_valid[e]     = tb_qr_valid_i[e];
      u_if.tb_qr_ready[e]     = tb_qr_ready_i[e];
      u_if.tb_qr_data[e]      = tb_qr_data_i[e];
      u_if.qr_dist_valid[e]   = qr_dist_valid_i[e];
      u_if.qr_dist_ready[e]   = qr_dist_ready_i[e];
      u_if.qr_dist_data[e]    = qr_dist_data_i[e];
    end
  end

  always_comb begin
    u_if.dist_lane_valid = '0;
    u_if.lane_rob_valid  = '0;
    u_if.lane_rob_ready  = '0;
    u_if.lane_rob_data   = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      u_if.dist_lane_valid[l] = dist_lane_valid_i[l];
      u_if.lane_rob_valid[l]  = lane_rob_valid_i[l];
      u_if.lane_rob_ready[l]  = lane_rob_ready_i[l];
      u_if.lane_rob_data[l]   = lane_rob_data_i[l];
    end
  end

  assign u_if.jm_tb_cmd          = jm_tb_cmd_i;
  assign u_if.dist_lane_data     = dist_lane_data_i;
  assign u_if.rob_dist_free      = rob_dist_free_i;
  assign u_if.rob_wr_valid       = rob_wr_valid_i;
  assign u_if.rob_wr_ready       = rob_wr_ready_i;
  assign u_if.rob_wr_vec         = rob_wr_vec_i;
  assign u_if.wr_jm_retire_valid = wr_jm_retire_valid_i;
  assign u_if.wr_jm_retire       = wr_jm_retire_i;
  assign u_if.jm_kill_mask       = jm_kill_mask_i;

  initial vtm_top_probe_pkg::vif = u_if;
endmodule
