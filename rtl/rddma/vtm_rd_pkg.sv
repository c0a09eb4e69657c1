// vtm_rd_pkg: types shared by the read DMA's sub-modules.
// Function: the per-burst record that the command splitter writes into the read-ID table when it
//   issues a burst. Lane fields are sized for the widest bus (BEAT_LANES_MAX lanes of 32 bits);
//   a narrower bus leaves their upper bits zero.
// Latency: none (package).
// Handshakes: none.
package vtm_rd_pkg;

  import vtm_pkg::*;

  localparam int unsigned RD_LANE_W = unsigned'($clog2(BEAT_LANES_MAX));

  typedef struct packed {
    vtm_fetch_dest_e      dest;
    logic [CTX_W-1:0]     ctx;
    logic [RING_W-1:0]    ring;
    logic [QR_IDX_W-1:0]  engine;
    logic [TB_SLOT_W-1:0] slot;
    // Tile fetch: slot element of beat lane 0 of the burst's first beat (modulo 2^TB_ELEM_W).
    // Descriptor fetch: word index of beat lane 0 within the descriptor's 64-byte block.
    logic [TB_ELEM_W-1:0] elem;
    logic [RD_LANE_W-1:0] lane_first;  // first lane carrying data in the burst's first beat
    logic [RD_LANE_W-1:0] lane_last;   // last lane carrying data in the burst's last beat
    logic [AXI_AW-1:0]    addr;        // ARADDR of the burst
  } vtm_rd_burst_t;

endpackage
