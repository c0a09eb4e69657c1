// vtm_dbg_pkg: definitions of the debug unit (vtm_dbg and its blocks).
// Function: counter increment width and the map of built counters, trace event and entry
//   layouts and the trace event classes, and the rotation replay's status for the counters and
//   the trace (derived in vtm_top from the replay's handshakes).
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

  // A counter index is built when it is a global counter other than 15, or an engine or lane
  // counter of an engine or lane that exists.
  function automatic logic vtm_cnt_mapped(int unsigned idx, int unsigned num_qr,
                                          int unsigned num_lanes);
    int unsigned off;
    if (idx < CNT_ENGINE_BASE) begin
      return idx <= CNT_JM_DESCS;
    end
    if (idx < CNT_LANE_BASE) begin
      off = idx - CNT_ENGINE_BASE;
      return ((off / CNT_ENGINE_STRIDE) < num_qr) && ((off % CNT_ENGINE_STRIDE) < CNT_E_NUM);
    end
    if (idx < CNT_NUM) begin
      off = idx - CNT_LANE_BASE;
      return ((off / CNT_LANE_STRIDE) < num_lanes) && ((off % CNT_LANE_STRIDE) < CNT_L_NUM);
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
  // ring of a cycle; the QR_DONE and REP_DONE classes of engine e follow the fixed ones.
  localparam int unsigned TRC_CLS_DESC = 0;
  localparam int unsigned TRC_CLS_START = 1;
  localparam int unsigned TRC_CLS_END = 2;
  localparam int unsigned TRC_CLS_ABORT = 3;
  localparam int unsigned TRC_CLS_TILE = 4;
  localparam int unsigned TRC_CLS_STATE = 5;
  localparam int unsigned TRC_CLS_QR0 = 6;  // QR_DONE of engine e: TRC_CLS_QR0 + e

  // Rotation replay of one engine: status levels for the counters and the group-done event for
  // the trace.
  typedef struct packed {
    logic                busy;         // the replay holds a y vector
    logic                y_offered;    // the tile buffer offers a y vector to the replay
    logic                y_tile_out;   // a TILE_Y tile's last vector left the tile buffer
    logic                starved;      // ready for a y vector, none offered
    logic                blocked;      // output offered, distributor not ready
    logic                dir_blocked;  // the QR engine's direction record waits for the store
    logic                group_done;   // a group's last vector left the replay (pulse)
    logic [RING_W-1:0]   ring;         // of the group (with group_done)
    logic [CTX_W-1:0]    ctx;
    logic [VCOUNT_W-1:0] vec_first;    // first vector index of the group's last tile
  } vtm_rep_dbg_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
