// vtm_rep_pkg: definitions of the rotation replay (vtm_rot_replay) and its submodules.
// Function: the beat format of the replay pipeline (a y vector travels as NR_MAX row beats, one
//   complex W word per cycle; a Re pass sees it as two part beats, the real and the imaginary
//   parts of all rows), the Re-pass processor modes, the unity constant that makes a processor
//   pass a word through unchanged, the stage maps of the Re-pass processors and the latency of
//   every pipeline section (the output buffer depth is derived from their sum).
// Latency: none (package).
package vtm_rep_pkg;

  import vtm_pkg::*;
  import vtm_qr_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Beats. A vector occupies REP_BEATS consecutive cycles in every section of the pipeline: row
  // beat r holds row r; in a Re pass beat 0 holds the real parts, beat 1 the imaginary parts and
  // the other beats are idle.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned REP_BEATS = NR_MAX;
  localparam int unsigned REP_BEAT_W = $clog2(REP_BEATS);
  localparam logic [REP_BEAT_W-1:0] REP_BEAT_LAST = REP_BEAT_W'(REP_BEATS - 1);
  localparam logic [REP_BEAT_W-1:0] REP_PART_RE = '0;
  localparam logic [REP_BEAT_W-1:0] REP_PART_IM = REP_BEAT_W'(1);

  // What travels beside every beat: its index in the vector and the vector's record entry.
  typedef struct packed {
    logic [REP_BEAT_W-1:0] beat;
    logic [REC_W-1:0]      rec;
  } vtm_rep_tag_t;

  // One part of a vector: the real (or imaginary) W words of every row.
  typedef vtm_qr_w_t [NR_MAX-1:0] vtm_rep_part_t;

  // What the output buffer keeps of an input vector besides its z.
  typedef struct packed {
    vtm_tile_hdr_t   hdr;
    logic [YT_W-1:0] vec;
    logic            last;
    logic            err;
  } vtm_rep_vmeta_t;

  // Direction store entry of an Im pass, per row: the row's 2D rotation and whether the pass
  // rotates the row at all (j < nt and j <= i < nr).
  typedef struct packed {
    logic                      act;
    logic                      coarse;
    logic [CORDIC_2D_ITER-1:0] dir;
  } vtm_rep_im_ent_t;

  // ---------------------------------------------------------------------------------------------
  // Re-pass processor mode: the number m of components the pass's vectoring annihilated, which
  // names its processor (specification, "Annihilation sequence"); REP_RE_NONE for an absent pass.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    REP_RE_NONE = 2'd0,  // pass absent for the size: every word passes unchanged
    REP_RE_2D   = 2'd1,  // m = 1: 2D CORDIC on rows j, j+1
    REP_RE_H3   = 2'd2,  // m = 2: Householder 3D CORDIC on rows j .. j+2
    REP_RE_4D   = 2'd3   // m = 3: 4D CORDIC on rows j .. j+3
  } vtm_rep_re_mode_e;

  // Unity constant: csd(x, 1) = x exactly, so a word that a pass does not touch goes through the
  // same compensation tree unchanged.
  localparam vtm_qr_csd_t REP_CSD_ONE = '{
      DNONE,
      DNONE,
      DNONE,
      DNONE,
      DNONE,
      DNONE,
      DNONE,
      '{1'b1, 1'b0, 5'd0}
  };

  // ---------------------------------------------------------------------------------------------
  // Re-pass processors. A processor that serves passes of up to MAXM annihilated components has
  // one micro-rotation per register stage: MAXM = 3 has the 23 stages of the 4D sequence and
  // runs a Householder 3D or 2D operation on the stages that hold the first use of each shift
  // (the Householder 3D micro-rotation n and the 2D micro-rotation n both use the shift n);
  // MAXM = 2 has the 17 Householder 3D stages and runs the 2D micro-rotation n on stage n.
  // MAXM = 1 is the 2D rotation processor of the Im passes (two micro-rotations per stage).
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned rep_re_stages(input int unsigned maxm);
    return (maxm >= 3) ? CORDIC_4D_ITER : CORDIC_H3_ITER;
  endfunction

  // Householder 3D (and 2D) micro-rotation index performed by stage n of a Re-pass processor,
  // or -1 where the stage passes its operands through in those modes.
  function automatic int rep_re_step(input int unsigned maxm, input int unsigned n);
    if (maxm < 3) begin
      return int'(n);
    end
    if ((n == 0) || (QR_4D_SHIFT[n] != QR_4D_SHIFT[n-1])) begin
      return int'(QR_4D_SHIFT[n]);
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Latencies in cycles, from a beat in a section's input register to the same beat in the
  // section's output register.
  // ---------------------------------------------------------------------------------------------
  // 2D rotation processor: 8 micro-rotation stages, 2 compensation stages, 1 output stage.
  localparam int unsigned REP_ROT2D_LAT = CORDIC_2D_ITER / 2 + 3;

  function automatic int unsigned rep_rotre_lat(input int unsigned maxm);
    return (maxm >= 2) ? rep_re_stages(maxm) + 3 : REP_ROT2D_LAT;
  endfunction

  // Rows to parts: the real part beat leaves one cycle after the last row arrived.
  localparam int unsigned REP_TURN_RP_LAT = REP_BEATS;
  // Parts to rows: row 0 leaves one cycle after the imaginary part arrived.
  localparam int unsigned REP_TURN_PR_LAT = 2;

  // Whole Re pass j: turn, processor, turn back.
  function automatic int unsigned rep_re_pass_lat(input int unsigned j);
    return REP_TURN_RP_LAT + rep_rotre_lat(NR_MAX - 1 - j) + REP_TURN_PR_LAT;
  endfunction

  // Issue to the cycle the vector's z is written into the output buffer: the serializer's row
  // 0 one cycle after issue, every pass of the table in order, then the z stage (the last row
  // converted one cycle after it arrives, the write one cycle later).
  function automatic int unsigned rep_latency();
    int unsigned lat;
    lat = 1;
    for (int unsigned j = 0; j < NT_MAX; j++) begin
      lat = lat + REP_ROT2D_LAT;
      if (NR_MAX - 1 - j >= 1) begin
        lat = lat + rep_re_pass_lat(j);
      end
    end
    return lat + (REP_BEATS - 1) + 1;
  endfunction

endpackage
