// vtm_top_probe_if: internal handshakes of vtm_top for the top-level tests, driven by the bound
// probe module vtm_top_probe (classes reach it through vtm_probe_pkg::top_vif, never through
// hierarchical references). Arrays are sized to the largest configuration; entries at and above
// num_qr / num_lanes / num_rings are 0 (ring states IDLE). Sample mid-cycle (falling clock edge):
// a handshake is valid & ready.
interface vtm_top_probe_if
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
(
    input logic clk_i
);
  int unsigned                                 num_qr;
  int unsigned                                 num_lanes;
  int unsigned                                 num_rings;
  logic                                        rst_n;
  // Job manager -> tile buffers: tile commands (valid per engine, shared command)
  logic            [   QR_LIMIT-1:0]           jm_tb_cmd_valid;
  logic            [   QR_LIMIT-1:0]           jm_tb_cmd_ready;
  vtm_tile_cmd_t                               jm_tb_cmd;
  // Tile buffers -> QR engines
  logic            [   QR_LIMIT-1:0]           tb_qr_valid;
  logic            [   QR_LIMIT-1:0]           tb_qr_ready;
  vtm_qr_in_t      [   QR_LIMIT-1:0]           tb_qr_data;
  // QR engines -> distributor (R is not exported)
  logic            [   QR_LIMIT-1:0]           qr_dist_valid;
  logic            [   QR_LIMIT-1:0]           qr_dist_ready;
  vtm_tile_hdr_t   [   QR_LIMIT-1:0]           qr_dist_hdr;
  logic            [   QR_LIMIT-1:0][YT_W-1:0] qr_dist_vec;
  logic            [   QR_LIMIT-1:0]           qr_dist_last;
  // Distributor -> lanes (one-hot valid, shared data)
  logic            [LANES_LIMIT-1:0]           dist_lane_valid;
  vtm_vec_tag_t                                dist_lane_tag;
  // Lanes -> output reorder
  logic            [LANES_LIMIT-1:0]           lane_rob_valid;
  logic            [LANES_LIMIT-1:0]           lane_rob_ready;
  vtm_vec_tag_t    [LANES_LIMIT-1:0]           lane_rob_tag;
  logic                                        rob_dist_free;
  // Output reorder -> write DMA
  logic                                        rob_wr_valid;
  logic                                        rob_wr_ready;
  vtm_vec_tag_t                                rob_wr_tag;
  // Write DMA -> job manager: retire pulses
  logic                                        wr_jm_retire_valid;
  vtm_retire_t                                 wr_jm_retire;
  // Kill mask
  vtm_ctx_mask_t                               kill_mask;
  // Register file -> job manager: ring control pulses (a CTRL write reaching the core); job
  // manager -> register file: ring state
  vtm_ring_cmd_t   [RINGS_LIMIT-1:0]           ring_cmd;
  vtm_ring_state_e [RINGS_LIMIT-1:0]           ring_state;
endinterface
