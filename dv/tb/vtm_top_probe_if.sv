// vtm_top_probe_if: internal handshakes of vtm_top that the top-level tests observe (tile
// commands of the job manager, QR engine input and output, distributor to lanes, lanes to the
// reorder buffer, reorder buffer to the write DMA, retire pulses, kill mask). Driven only by the
// bound probe vtm_top_probe; the tests read it through vtm_top_probe_pkg::vif. Sized for the
// largest configuration: entries above NUM_QR or NUM_LANES read 0.
interface vtm_top_probe_if;
  import vtm_pkg::*;

  // Job manager to tile buffers: tile commands (one valid per engine, shared command)
  logic          [   QR_LIMIT-1:0] jm_tb_cmd_valid;
  logic          [   QR_LIMIT-1:0] jm_tb_cmd_ready;
  vtm_tile_cmd_t                   jm_tb_cmd;
  // Tile buffers to QR engines
  logic          [   QR_LIMIT-1:0] tb_qr_valid;
  logic          [   QR_LIMIT-1:0] tb_qr_ready;
  vtm_qr_in_t    [   QR_LIMIT-1:0] tb_qr_data;
  // QR engines to the distributor
  logic          [   QR_LIMIT-1:0] qr_dist_valid;
  logic          [   QR_LIMIT-1:0] qr_dist_ready;
  vtm_qr_vec_t   [   QR_LIMIT-1:0] qr_dist_data;
  // Distributor to lanes (one-hot valid, shared data), reorder buffer entry freed
  logic          [LANES_LIMIT-1:0] dist_lane_valid;
  vtm_lane_in_t                    dist_lane_data;
  logic                            rob_dist_free;
  // Lanes to the reorder buffer
  logic          [LANES_LIMIT-1:0] lane_rob_valid;
  logic          [LANES_LIMIT-1:0] lane_rob_ready;
  vtm_lane_out_t [LANES_LIMIT-1:0] lane_rob_data;
  // Reorder buffer to the write DMA
  logic                            rob_wr_valid;
  logic                            rob_wr_ready;
  vtm_wr_vec_t                     rob_wr_vec;
  // Write DMA to the job manager: retire pulses
  logic                            wr_jm_retire_valid;
  vtm_retire_t                     wr_jm_retire;
  // Job manager kill mask (bit ring * 2 + slot)
  vtm_ctx_mask_t                   jm_kill_mask;
endinterface
