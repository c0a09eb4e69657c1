// vtm_rep_pkg: definitions of the rotation replay (vtm_rot_replay) and its submodules.
// Function: the beat format of the replay pipeline (a y vector travels as row beats, one complex
//   W word per cycle; a Re pass sees it as two part beats, the real and the imaginary parts of
//   its rows), the Re-pass processor modes, the unity constant that makes a processor pass a
//   word through unchanged, the stage map of the Re-pass processor, the z conversion, and the
//   schedule: the cycle, counted from issue, at which each pass's first beat enters its
//   processor. Three processors serve two passes each on disjoint cycles of every 4-cycle
//   interval; the schedule adds the register delays that keep them disjoint.
// Latency: none (package).
package vtm_rep_pkg;

  import vtm_pkg::*;
  import vtm_qr_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Beats. Vectors enter the pipeline REP_BEATS cycles apart or more, on a common 4-cycle grid
  // while any vector is inside (vtm_rot_replay). A row beat carries row `beat`; a part beat
  // carries the real (REP_PART_RE) or the imaginary (REP_PART_IM) parts of its rows.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned REP_BEATS = NR_MAX;
  localparam int unsigned REP_BEAT_W = $clog2(REP_BEATS);
  localparam logic [REP_BEAT_W-1:0] REP_BEAT_LAST = REP_BEAT_W'(REP_BEATS - 1);
  localparam logic [REP_BEAT_W-1:0] REP_PART_RE = '0;
  localparam logic [REP_BEAT_W-1:0] REP_PART_IM = REP_BEAT_W'(1);

  // What travels beside every beat: its row (or part), the vector's record entry, and which of
  // its processor's two passes the beat belongs to (0: the earlier pass of the pair).
  typedef struct packed {
    logic [REP_BEAT_W-1:0] beat;
    logic [REC_W-1:0]      rec;
    logic                  sel;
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
    REP_RE_2D   = 2'd1,  // m = 1: 2D CORDIC on the first two rows of the part
    REP_RE_H3   = 2'd2,  // m = 2: Householder 3D CORDIC on the first three
    REP_RE_4D   = 2'd3   // m = 3: 4D CORDIC on all four
  } vtm_rep_re_mode_e;

  // Word of the 2D rotation processor: the 2D operation never exceeds 79.6 (specification,
  // "Number formats and word lengths"), so Q7.15 holds it; the result is that of the C word.
  localparam int unsigned REP_C2D = QR_C - 1;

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
  // Re-pass processor: the 23 stages of the 4D sequence, one micro-rotation per stage. A
  // Householder 3D or 2D operation runs on the stages that hold the first use of each shift (the
  // Householder 3D micro-rotation n and the 2D micro-rotation n both take their terms of shift
  // n there); rep_re_step gives that micro-rotation's index, -1 where those kinds pass through.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned REP_RE_STAGES = CORDIC_4D_ITER;
  // Direction bits of a Re-pass beat in stage order: [n][b] for operand b + 2 in stage n.
  typedef logic [REP_RE_STAGES-1:0][QR_RE_DIRS-1:0] vtm_rep_re_dir_t;

  function automatic int rep_re_step(input int unsigned n);
    if ((n == 0) || (QR_4D_SHIFT[n] != QR_4D_SHIFT[n-1])) begin
      return int'(QR_4D_SHIFT[n]);
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // z output conversion: z = sat(rs(w, 5), 16). The rounding bit enters zero-extended:
  // unsigned' keeps every tool from extending its sign.
  // ---------------------------------------------------------------------------------------------
  typedef logic signed [RZ_W-1:0] vtm_rep_rz_t;

  function automatic vtm_rep_rz_t rep_conv_z(input vtm_qr_w_t w);
    localparam int unsigned ZW = QR_W - QR_Z_SHIFT + 1;
    logic signed [ZW-1:0] t;
    t = ZW'(w >>> QR_Z_SHIFT) + signed'(ZW'(unsigned'(w[QR_Z_SHIFT-1])));
    if (t > ZW'(2 ** (RZ_W - 1) - 1)) begin
      return vtm_rep_rz_t'(2 ** (RZ_W - 1) - 1);
    end else if (t < -ZW'(2 ** (RZ_W - 1))) begin
      return vtm_rep_rz_t'(-(2 ** (RZ_W - 1)));
    end
    return signed'(t[RZ_W-1:0]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Latencies in cycles. A processor's result is combinational from its last register (the
  // compensation's adder) and is registered by its consumer.
  // ---------------------------------------------------------------------------------------------
  // 2D rotation processor: 8 micro-rotation stages, 1 compensation stage.
  localparam int unsigned REP_ROT2D_LAT = CORDIC_2D_ITER / 2 + 1;
  // Re-pass processor: 23 micro-rotation stages, 1 compensation stage.
  localparam int unsigned REP_ROTRE_LAT = REP_RE_STAGES + 1;
  // Corner turn in: the real part beat one cycle after the last row, the imaginary one after it.
  // Corner turn out: the first row two cycles after the real part beat.
  localparam int unsigned REP_TURN_IN_LAT = 1;
  localparam int unsigned REP_TURN_OUT_LAT = 2;

  // Smallest delay d (0 .. 3) such that BEATS beats from cycle t + d use no cycle modulo 4 that
  // the USED beats from cycle u use; 4 when there is none (rejected at elaboration).
  function automatic int unsigned rep_align(input int unsigned t, input int unsigned beats,
                                            input int unsigned u, input int unsigned used);
    for (int unsigned d = 0; d < 4; d++) begin
      bit ok;
      ok = 1'b1;
      for (int unsigned a = 0; a < beats; a++) begin
        for (int unsigned b = 0; b < used; b++) begin
          if (((t + d + a) % 4) == ((u + b) % 4)) begin
            ok = 1'b0;
          end
        end
      end
      if (ok) begin
        return d;
      end
    end
    return 4;
  endfunction

  // Schedule (NR_MAX = NT_MAX = 4): cycle, counted from issue, at which the first beat of each
  // pass is in its processor's input register. Processor A: IM 0 (4 row beats). Processor R:
  // RE 0 and RE 1 (2 part beats each). Processor B: IM 1 (rows 1 .. 3) and IM 3 (row 3).
  // Processor C: IM 2 (rows 2, 3) and RE 2 (2 part beats). The serializer sends row 0 one cycle
  // after issue; a row is final after the last pass that touches it (RE j for row j, IM 3 for
  // row 3) and leaves the pipeline for the z stage there. A delay in front of RE 1, RE 2 and
  // IM 3 moves each onto the cycles its processor's other pass leaves free; the delay in front
  // of IM 1 (rep_sched_im3) is the one that makes IM 3, the last pass, start soonest.
  localparam int unsigned REP_T_IM0 = 1;
  localparam int unsigned REP_T_RE0 = REP_T_IM0 + (REP_BEATS - 1) + REP_ROT2D_LAT + REP_TURN_IN_LAT;

  // IM 3's start for a delay d_im1 in front of IM 1, each later delay the smallest that fits.
  function automatic int unsigned rep_sched_im3(input int unsigned d_im1);
    int unsigned t_im1;
    int unsigned t;
    int unsigned t_im2;
    t_im1 = REP_T_RE0 + REP_ROTRE_LAT + REP_TURN_OUT_LAT + d_im1;
    t = t_im1 + 2 + REP_ROT2D_LAT + REP_TURN_IN_LAT;
    t = t + rep_align(t, 2, REP_T_RE0, 2);
    t_im2 = t + REP_ROTRE_LAT + REP_TURN_OUT_LAT;
    t = t_im2 + 1 + REP_ROT2D_LAT + REP_TURN_IN_LAT;
    t = t + rep_align(t, 2, t_im2, 2);
    t = t + REP_ROT2D_LAT + REP_TURN_OUT_LAT;
    return t + rep_align(t, 1, t_im1, 3);
  endfunction

  function automatic int unsigned rep_best_d_im1();
    int unsigned best;
    best = 0;
    for (int unsigned d = 1; d < 4; d++) begin
      if (rep_sched_im3(d) < rep_sched_im3(best)) begin
        best = d;
      end
    end
    return best;
  endfunction

  localparam int unsigned REP_D_IM1 = rep_best_d_im1();
  localparam int unsigned REP_T_IM1 = REP_T_RE0 + REP_ROTRE_LAT + REP_TURN_OUT_LAT + REP_D_IM1;
  localparam int unsigned REP_N_RE1 = REP_T_IM1 + 2 + REP_ROT2D_LAT + REP_TURN_IN_LAT;
  localparam int unsigned REP_D_RE1 = rep_align(REP_N_RE1, 2, REP_T_RE0, 2);
  localparam int unsigned REP_T_RE1 = REP_N_RE1 + REP_D_RE1;
  localparam int unsigned REP_T_IM2 = REP_T_RE1 + REP_ROTRE_LAT + REP_TURN_OUT_LAT;
  localparam int unsigned REP_N_RE2 = REP_T_IM2 + 1 + REP_ROT2D_LAT + REP_TURN_IN_LAT;
  localparam int unsigned REP_D_RE2 = rep_align(REP_N_RE2, 2, REP_T_IM2, 2);
  localparam int unsigned REP_T_RE2 = REP_N_RE2 + REP_D_RE2;
  localparam int unsigned REP_N_IM3 = REP_T_RE2 + REP_ROT2D_LAT + REP_TURN_OUT_LAT;
  localparam int unsigned REP_D_IM3 = rep_align(REP_N_IM3, 1, REP_T_IM1, 3);
  localparam int unsigned REP_T_IM3 = REP_N_IM3 + REP_D_IM3;
  // Rows final (in the cycle the z stage takes them, combinational from a processor result).
  localparam int unsigned REP_T_Z0 = REP_T_RE0 + REP_ROTRE_LAT + 1;
  localparam int unsigned REP_T_Z1 = REP_T_RE1 + REP_ROTRE_LAT + 1;
  localparam int unsigned REP_T_Z2 = REP_T_RE2 + REP_ROT2D_LAT + 1;
  localparam int unsigned REP_T_Z3 = REP_T_IM3 + REP_ROT2D_LAT;
  // The last cycle any beat of a vector is in a processor's input register: a vector issued
  // later than this after the previous one cannot meet it in a processor, whatever the grid.
  localparam int unsigned REP_T_SPAN = REP_T_IM3;
  // Issue to the cycle the vector's z is written into the output buffer (one after row 3 is
  // final).
  localparam int unsigned REP_LATENCY = REP_T_Z3 + 1;

  // The same for users outside the replay: the debug unit sizes its count of the vectors a
  // replay holds by it (at most its output buffer's 64 slots and the input register, well below
  // the count's range of rep_latency() + 8).
  function automatic int unsigned rep_latency();
    return REP_LATENCY;
  endfunction

endpackage
