// vtm_wr_pkg: types shared by the write DMA's sub-modules.
// Function: the aligned write item (one vector's LLR bytes or one status word) that the aligner
//   hands to the packer, and the closed-burst record that the packer writes into the burst
//   table. Data and byte masks travel beside the item on ports sized by the bus width.
// Latency: none (package).
// Handshakes: none.
package vtm_wr_pkg;

  import vtm_pkg::*;

  // Beats one item can touch on the narrowest bus (64 bits): start offset up to 7 plus
  // LLR_PER_VEC_MAX bytes.
  localparam int unsigned WR_SPAN_BEATS_MAX = (7 + LLR_PER_VEC_MAX + 7) / 8;
  localparam int unsigned WR_SPAN_CNT_W = unsigned'($clog2(WR_SPAN_BEATS_MAX + 1));
  localparam int unsigned WR_LEN_W = unsigned'($clog2(AXI_BURST_MAX));

  typedef struct packed {
    logic [AXI_AW-1:0]        addr;         // byte address of the item's first byte
    logic [CTX_W-1:0]         ctx;
    logic [RING_W-1:0]        ring;
    logic                     status;       // status write-back (its own burst)
    logic                     cont;         // starts where the previous item of ctx ended
    logic                     close_after;  // close the burst after this item (job end, status)
    logic                     end_aligned;  // the item ends on a beat boundary
    logic [WR_SPAN_CNT_W-1:0] nbeats;       // beats the item touches
  } vtm_wr_item_t;

  typedef struct packed {
    logic [AXI_AW-1:0]       addr;    // AWADDR, beat aligned
    logic [WR_LEN_W-1:0]     len;     // AWLEN
    logic                    status;  // status write-back burst: answered by a status ack
    logic [CTX_W-1:0]        ctx;
    logic [RING_W-1:0]       ring;
    logic [RETIRE_CNT_W-1:0] nvec;    // vectors whose last byte is in this burst
  } vtm_wr_burst_t;

endpackage
