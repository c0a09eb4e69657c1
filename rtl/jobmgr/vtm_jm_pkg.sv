// vtm_jm_pkg: types shared by the sub-modules of the job manager.
// Function: the validated descriptor as the job manager keeps it (fields plus values derived
//   once per job), the tile that a ring's tile generator offers to the dispatcher, and a small
//   shift-add product used for the per-job element and byte counts.
// Latency: none (package).
// Handshakes: none; each struct's user documents its interface.
// Each sub-module uses only some of the constants.
/* verilator lint_off UNUSEDPARAM */
package vtm_jm_pkg;

  import vtm_pkg::*;

  localparam int unsigned STRIDE_W = 32;  // descriptor strides are 32-bit byte counts
  localparam int unsigned TAG_STATUS_W = 16;  // job tag bits returned in the status word
  localparam int unsigned OUT_CNT_W = VCOUNT_W + 1;  // vectors dispatched and not yet retired
  localparam int unsigned ELEMS_W = TB_ELEM_W + 1;  // complex elements of a tile, 0..32

  // Descriptor flags (word DW_FLAGS).
  typedef struct packed {
    logic step;     // single-step: each tile of the job waits for a step pulse
    logic capture;  // capture armed for this job
    logic wb;       // write the status word back
    logic irq;      // raise JOB_DONE when the job completes with ST_OK
  } vtm_desc_flags_t;

  // A validated descriptor with the values the tile generator derives from it.
  typedef struct packed {
    vtm_det_params_t         params;        // llr_inv is filled in when the job starts
    vtm_desc_flags_t         flags;
    logic [G_W-1:0]          g;             // subcarriers per H, 1..G_MAX
    logic [VCOUNT_W-1:0]     count;         // vectors of the job
    logic [AXI_AW-1:0]       h_base;
    logic [AXI_AW-1:0]       y_base;
    logic [AXI_AW-1:0]       llr_base;
    logic [STRIDE_W-1:0]     h_stride;
    logic [STRIDE_W-1:0]     y_stride;
    logic [STRIDE_W+1:0]     y_stride_x3;   // 3 * y_stride
    logic [TAG_STATUS_W-1:0] tag;
    logic                    y_run;         // y_stride == NR * 4: the y vectors are contiguous
    logic [ELEMS_W-1:0]      h_elems;       // NR * NT
    logic [LLR_BYTES_W-1:0]  llr_bytes;     // NT * bits per symbol
    logic [LLR_BYTES_W+1:0]  llr_bytes_x3;  // 3 * llr_bytes
  } vtm_jm_desc_t;

  // A tile offered by a ring's tile generator to the dispatcher.
  typedef struct packed {
    vtm_tile_hdr_t       hdr;       // llr_inv in hdr.params is the job's sampled value
    logic [AXI_AW-1:0]   h_addr;    // this group's H
    logic [AXI_AW-1:0]   y_addr;    // the tile's first y vector
    logic [STRIDE_W-1:0] y_stride;
    logic                y_run;
    logic [ELEMS_W-1:0]  h_elems;   // NR * NT, the H fetch (TILE_H only)
    logic [ELEMS_W-1:0]  y_elems;   // nvec * NR
    logic [ELEMS_W-1:0]  elems;     // the tile command's element count
  } vtm_jm_tile_t;

  // Job events of one ring for the debug unit (trace and capture), single-cycle pulses with
  // their fields; several can fall in one cycle.
  typedef struct packed {
    logic                    start;        // a validated descriptor started in a job context
    logic [CTX_W-1:0]        start_ctx;
    logic [TAG_STATUS_W-1:0] start_tag;
    logic                    done;         // the head job completed (CONS advances)
    logic [TAG_STATUS_W-1:0] done_tag;
    vtm_status_e             done_status;
    logic                    derr;         // a descriptor failed (bad fields or read error)
    logic [TAG_STATUS_W-1:0] derr_tag;     // the failed descriptor's tag field as read
    vtm_status_e             derr_status;
    logic                    abort_acc;    // an abort was accepted
  } vtm_jm_dbg_evt_t;

  // Product of two small unsigned numbers by shift and add (no multiplier): a * b. Units that
  // import the package without using it are not an error.
  (* unused *)
  function automatic logic [5:0] vtm_mul3x3(logic [2:0] a, logic [2:0] b);
    logic [5:0] p0;
    logic [5:0] p1;
    logic [5:0] p2;
    p0 = b[0] ? {3'b000, a} : 6'd0;
    p1 = b[1] ? {2'b00, a, 1'b0} : 6'd0;
    p2 = b[2] ? {1'b0, a, 2'b00} : 6'd0;
    return p0 + p1 + p2;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
