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

  // Bandwidth regulation: the beats of one part of a tile's cost (H, y or LLR), 0..31. The
  // largest part is the LLR run of a 64-bit bus tile, 17 beats (vtm_jm_bw_bucket checks the
  // bounds at elaboration).
  localparam int unsigned BW_PART_W = 5;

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
    vtm_tile_hdr_t        hdr;        // llr_inv in hdr.params is the job's sampled value
    logic [AXI_AW-1:0]    h_addr;     // this group's H
    logic [AXI_AW-1:0]    y_addr;     // the tile's first y vector
    logic [STRIDE_W-1:0]  y_stride;
    logic                 y_run;
    logic [ELEMS_W-1:0]   h_elems;    // NR * NT, the H fetch (TILE_H only)
    logic [ELEMS_W-1:0]   y_elems;    // nvec * NR
    logic [ELEMS_W-1:0]   elems;      // the tile command's element count
    // Bandwidth cost of the tile in AXI data beats, by part (register map, "Bandwidth
    // regulation"): H fetch (TILE_H), y fetches, LLR bytes, and the status write of a job's
    // last tile with write-back. Used only when the ring's regulation is on.
    logic [BW_PART_W-1:0] bw_h;
    logic [BW_PART_W-1:0] bw_y;
    logic [BW_PART_W-1:0] bw_llr;
    logic                 bw_status;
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

  // Beats that a run of nbytes bytes starting at an address with low bits off occupies on a bus
  // of 2^lg_b bytes per beat (lg_b 3 or 4): floor(((off mod 2^lg_b) + nbytes + 2^lg_b - 1) /
  // 2^lg_b). Shift and add only; off is the address's bits 3:0.
  (* unused *)
  function automatic logic [BW_PART_W-1:0] vtm_bw_beats(logic [3:0] off, logic [7:0] nbytes,
                                                        int unsigned lg_b);
    logic [8:0] sum;
    logic [3:0] round_b;
    round_b = (lg_b == 3) ? 4'b0111 : 4'b1111;  // 2^lg_b - 1: 8 or 16 bytes per beat
    sum     = 9'(nbytes) + 9'(off & round_b) + 9'(round_b);
    return BW_PART_W'(sum >> lg_b);
  endfunction

  // Largest value of vtm_bw_beats for nbytes bytes at an address whose low bits are a multiple
  // of 2^lg_align (elaboration only).
  (* unused *)
  function automatic int unsigned vtm_bw_beats_max(int unsigned nbytes, int unsigned lg_b,
                                                   int unsigned lg_align);
    return ((1 << lg_b) - (1 << lg_align) + nbytes + (1 << lg_b) - 1) >> lg_b;
  endfunction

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
