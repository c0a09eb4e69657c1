// vtm_dbg_pkg: definitions of the debug unit (vtm_dbg and its blocks).
// Function: counter increment width and the map of built counters, trace event and entry
//   layouts and the trace event classes, and the handshakes and status levels that the debug
//   unit observes (vtm_dbg_evt_t, gathered in vtm_top).
// Latency: none (package).
// Handshakes: none; the users document their interfaces.
// Each user of the package uses only some of the definitions.
/* verilator lint_off UNUSEDPARAM */
package vtm_dbg_pkg;

  import vtm_pkg::*;

  localparam int unsigned CNT_INC_W = DP_CNT_W;  // largest increment of one cycle
  localparam int unsigned CNT_IDX_W = $clog2(CNT_NUM);
  localparam int unsigned TRC_TIME_W = 32;
  localparam int unsigned TRC_KINDS = 16;  // TRACE_FILTER kind bits

  // A counter index is built when it is a global counter other than 15, or an engine, lane or
  // ring counter of an engine, lane or ring that exists.
  function automatic logic vtm_cnt_mapped(int unsigned idx, int unsigned num_qr,
                                          int unsigned num_lanes, int unsigned num_rings);
    int unsigned off;
    if (idx < CNT_ENGINE_BASE) begin
      return idx <= CNT_JM_DESCS;
    end
    if (idx < CNT_LANE_BASE) begin
      off = idx - CNT_ENGINE_BASE;
      return ((off / CNT_ENGINE_STRIDE) < num_qr) && ((off % CNT_ENGINE_STRIDE) < CNT_E_NUM);
    end
    if (idx < CNT_RING_BASE) begin
      off = idx - CNT_LANE_BASE;
      return ((off / CNT_LANE_STRIDE) < num_lanes) && ((off % CNT_LANE_STRIDE) < CNT_L_NUM);
    end
    if (idx < CNT_NUM) begin
      off = idx - CNT_RING_BASE;
      return ((off / CNT_RING_STRIDE) < num_rings) && ((off % CNT_RING_STRIDE) < CNT_R_NUM);
    end
    return 1'b0;
  endfunction

  // A trace event as its source reports it (the timestamp is added at the event queue).
  typedef struct packed {
    vtm_trc_kind_e        kind;
    logic [RING_W-1:0]    ring;
    logic                 engine;
    logic [TRC_TAG_W-1:0] tag;
    logic [TRC_ARG_W-1:0] arg;
  } vtm_trc_evt_t;

  // A trace RAM entry.
  typedef struct packed {
    logic [TRC_TIME_W-1:0] time_stamp;
    vtm_trc_evt_t          evt;
  } vtm_trc_entry_t;

  // Event classes: one queue register each. Classes with one source per ring take the lowest
  // ring of a cycle; the QR_DONE and REP_DONE classes of engine e follow the fixed ones, and the
  // THROTTLE class (one source per ring) comes last, at TRC_CLS_QR0 + 2 * NUM_QR, so that the
  // arbitration order of the other classes is the same with and without it.
  localparam int unsigned TRC_CLS_DESC = 0;
  localparam int unsigned TRC_CLS_START = 1;
  localparam int unsigned TRC_CLS_END = 2;
  localparam int unsigned TRC_CLS_ABORT = 3;
  localparam int unsigned TRC_CLS_TILE = 4;
  localparam int unsigned TRC_CLS_STATE = 5;
  localparam int unsigned TRC_CLS_QR0 = 6;  // QR_DONE of engine e: TRC_CLS_QR0 + e

  // Index of the THROTTLE class of a debug unit with num_qr engines.
  function automatic int unsigned vtm_trc_cls_throttle(int unsigned num_qr);
    return TRC_CLS_QR0 + 2 * num_qr;
  endfunction

  // Observed handshakes and status of one QR engine's path: tile commands, the tile buffer's
  // QR and replay ports, the QR engine's output and direction records, the replay's output.
  typedef struct packed {
    logic jm_tb_cmd_valid;  // tile command offered to the engine's tile buffer
    logic jm_tb_cmd_ready;
    logic tb_qr_valid;      // tile buffer element offered to the QR engine
    logic tb_qr_ready;
    logic tb_qr_first;      // first element of a tile
    logic tb_qr_last;       // last element of a tile
    logic tb_rep_valid;     // tile buffer y vector offered to the rotation replay
    logic tb_rep_ready;
    logic tb_rep_last;      // last y vector of a TILE_Y tile
    logic qr_dist_valid;    // QR engine output vector offered to the distributor
    logic qr_dist_ready;
    logic qr_dist_last;     // last output vector of a tile
    logic qr_rep_valid;     // QR engine direction record offered to the replay's store
    logic qr_rep_ready;
    logic rep_dist_valid;   // replay z vector offered to the distributor
    logic rep_dist_ready;
    logic rep_dist_last;    // last vector of a tile
    logic gated;            // the clock of the QR engine and its replay is off this cycle
  } vtm_dbg_eng_evt_t;

  // Observed handshakes and status of one detection lane.
  typedef struct packed {
    logic                dist_lane_valid;  // vector sent by the distributor (credit-based)
    logic                lane_rob_valid;   // result offered to the output reorder
    logic                lane_rob_ready;
    logic [DP_CNT_W-1:0] dp_used;          // of the offered result
    logic [DP_CNT_W-1:0] relaxed_fills;    // of the offered result
    logic                starved;          // lane_dbg_starved_o
    logic                dp_hold;          // lane_dbg_dp_hold_o
    logic                gated;            // the lane's clock is off this cycle
  } vtm_dbg_lane_evt_t;

  // Everything the counters count, and the handshakes the trace and the capture share with
  // them. Entries of engines at or above NUM_QR and lanes at or above NUM_LANES are 0.
  typedef struct packed {
    logic                                m_axi_arvalid;   // AXI handshakes at vtm_top's ports
    logic                                m_axi_arready;
    logic                                m_axi_rvalid;
    logic                                m_axi_rready;
    logic                                m_axi_rlast;
    logic                                m_axi_awvalid;
    logic                                m_axi_awready;
    logic                                m_axi_wvalid;
    logic                                m_axi_wready;
    logic                                m_axi_bvalid;
    logic                                m_axi_bready;
    logic                                desc_last;       // a descriptor's last beat
    logic                                dist_no_credit;  // dist_dbg_no_credit_o
    logic                                dist_no_slot;    // dist_dbg_no_slot_o
    vtm_dbg_eng_evt_t [QR_LIMIT-1:0]     eng;
    vtm_dbg_lane_evt_t [LANES_LIMIT-1:0] lane;
    logic [RINGS_LIMIT-1:0]              throttled;       // ring r has work, too few tokens
  } vtm_dbg_evt_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
