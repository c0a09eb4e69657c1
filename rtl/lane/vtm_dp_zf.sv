// vtm_dp_zf: zero-forcing (ZF) completion of chosen discarded paths by one tree level, two paths
//   per cycle.
// Function: each valid entry of a DP list pair is extended by its first child at the level of
//   row ROW (its imaginary row when IS_IM, else its real row): L = z - sum of the shift-add
//   products r * symbol, the slicer c1 = -(M-1) + 2 #{k : L >= 2k d}, e1 = L - d c1,
//   u = min(|e1|, 2^15 - 1) and PED = sat(PED + (u^2 + 2^9) >> 10, PED_MAX); c1 is written into
//   the path at layer ROW. Framing (valid, last, vid) passes unchanged; a pair without entries
//   (a vector with an empty list) passes as it is. The tap offers each pair from stage 3 with
//   its symbols complete and its PED not yet updated, for users that need only the bits.
// Latency: 5 cycles (products, L, slicer beside e1, square, PED); the tap 3 cycles.
// Throughput: one pair per cycle.
// Handshakes: valid/ready in, out and tap; a pair leaves stage 3 only after the tap took it
//   (tie tap_ready_i to 1 when unused). in_ready_o depends on out_ready_i and tap_ready_i
//   through the stages (combinational). row_i belongs to the vector of the pair at the input and
//   is held by the user until its last pair is accepted: the products read it with every pair,
//   the other row constants are sampled with the first.
module vtm_dp_zf
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    parameter int unsigned ROW     = 0,
    parameter bit          IS_IM   = 1'b1,
    parameter vtm_mod_e    MOD_MAX = MOD_QAM256
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // DP list pairs completed to the level above, and the row of their vector
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  vtm_dp_pair_t in_pair_i,
    input  vtm_kb_row_t  row_i,
    // The same pairs completed to this level
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output vtm_dp_pair_t out_pair_o,
    // Early copy of each pair from stage 3: symbols complete (c1 written), PEDs not yet updated
    output logic         tap_valid_o,
    input  logic         tap_ready_i,
    output vtm_dp_pair_t tap_pair_o
);

  localparam int unsigned MMAX = 2 << int'(MOD_MAX);  // largest M of the configuration
  localparam int unsigned HALF = MMAX / 2;
  localparam int unsigned NSTG = 5;
  localparam int unsigned TAP_STG = 3;  // the stage whose pairs the tap offers
  localparam int unsigned CNT_W = $clog2(MMAX) + 1;
  localparam int unsigned MW = MAG_W;
  // Multiples j d kept for the slicer: j = 1 .. M/2-1 (at least d itself), 7 d < 2^18.
  localparam int unsigned JD_N = (HALF > 2) ? HALF - 1 : 1;
  localparam int unsigned JD_W = RZ_W + 2;  // |L| + 15 * 32767 < 2^23: e1 and -e1 never wrap

  if (ROW >= NT_MAX) begin : gen_row_check
    $error("vtm_dp_zf: ROW must be below NT_MAX");
  end

  typedef logic signed [L_W-1:0] lval_t;
  typedef logic signed [RZ_W-1:0] coef_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [JD_W-1:0] jd_t;
  localparam logic [CNT_W-1:0] CNT_ONE = 1;

  // Shift-add product of a coefficient with an odd symbol (the thesis, section 4.4.1, MU block),
  // in two adds: with (|s| - 1) / 2 = {b2, b1, b0} = 4 h' + l' (h' = b2, l' = {b1, b0}),
  // recoded as l = l' (l' < 3) or -1 (l' = 3) and h = b2 + (b1 & b0), |s| = 1 + 2l + 8h, so
  // s * c = cc + 2l cc + 8h cc with cc = c for s > 0, -c for s < 0 (l in {0, 1, 2, -1}, h in
  // {0, 1, 2}). Intermediate terms may wrap in PROD_W bits; the sum, |s * c| <= 15 * 2^15, does
  // not. A symbol 0 (not decided) gives 0.
  function automatic prod_t mul_sym(coef_t c, vtm_sym_t s);
    prod_t       cc;  // c with the sign of s
    prod_t       nc;  // -cc
    prod_t       lo;
    prod_t       hi;
    prod_t       zero;
    logic  [2:0] b;
    logic  [1:0] hsel;
    zero = '0;
    cc   = (s < 0) ? -prod_t'(c) : prod_t'(c);
    nc   = (s < 0) ? prod_t'(c) : -prod_t'(c);
    b    = 3'(unsigned'((s < 0) ? -s : s) >> 1);
    case (b[1:0])
      2'd0:    lo = zero;
      2'd1:    lo = cc <<< 1;
      2'd2:    lo = cc <<< 2;
      default: lo = nc <<< 1;
    endcase
    hsel = {b[2], b[1] & b[0]};  // h = 0, 1, 1, 2
    case (hsel)
      2'b00:   hi = zero;
      2'b11:   hi = cc <<< 4;
      default: hi = cc <<< 3;
    endcase
    return (s == 0) ? zero : cc + lo + hi;
  endfunction

  typedef struct packed {
    logic         first;
    vtm_dp_pair_t pair;
  } pass_t;

  // ---------------------------------------------------------------------------------------------
  // Pipeline control: stage k loads when it is empty or its content moves on. The pair in stage
  // TAP_STG moves on only once the tap has taken it (tap_done_q, or in this cycle); a user that
  // keeps tap_ready_i at 1 never holds the pipeline.
  // ---------------------------------------------------------------------------------------------
  logic [NSTG:0] stg_valid;
  logic [NSTG:0] stg_ready;
  logic [NSTG:1] stg_load;
  logic [NSTG:1] stg_valid_q;
  logic [NSTG:1] stg_hold;  // the stage's pair may not move on yet
  logic          first_q;  // the next input pair is the first of its vector
  logic          tap_done_q;  // the tap has taken the pair in stage TAP_STG
  logic          tap_fire;

  assign stg_valid[0] = in_valid_i;
  assign stg_ready[0] = stg_ready[1];
  for (genvar k = 1; k <= NSTG; k++) begin : gen_ctl
    if (k == TAP_STG) begin : gen_tap
      assign stg_hold[k] = ~(tap_done_q | tap_fire);
    end else begin : gen_free
      assign stg_hold[k] = 1'b0;
    end
    assign stg_valid[k] = stg_valid_q[k] & ~stg_hold[k];
    if (k == NSTG) begin : gen_last
      assign stg_ready[k] = ~stg_valid_q[k] | out_ready_i;
    end else begin : gen_mid
      assign stg_ready[k] = ~stg_valid_q[k] | (stg_ready[k+1] & ~stg_hold[k]);
    end
    assign stg_load[k] = stg_valid[k-1] & stg_ready[k];
  end

  assign tap_valid_o = stg_valid_q[TAP_STG] & ~tap_done_q;
  assign tap_fire    = tap_valid_o & tap_ready_i;

  // Set when the tap takes a pair that stays in the stage; a pair that moves on (or a new one
  // that enters) clears it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_done_q <= 1'b0;
    end else if (stg_ready[TAP_STG]) begin
      tap_done_q <= 1'b0;
    end else if (tap_fire) begin
      tap_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_valid_q <= '0;
      first_q     <= 1'b1;
    end else begin
      for (int unsigned k = 1; k <= NSTG; k++) begin
        if (stg_ready[k]) begin
          stg_valid_q[k] <= stg_valid[k-1];
        end
      end
      if (stg_load[1]) begin
        first_q <= in_pair_i.last;
      end
    end
  end

  assign in_ready_o = stg_ready[0];

  // ---------------------------------------------------------------------------------------------
  // Stage 1: products. Imaginary row: x * b + y * a; real row: x * a + y * (-b).
  // ---------------------------------------------------------------------------------------------
  coef_t [NT_MAX-1:0]             cur_cx;
  coef_t [NT_MAX-1:0]             cur_cy;
  coef_t                          s1_zp_q;
  logic  [  RZ_W-2:0]             s1_d_q;  // the clamped diagonal d
  logic  [       1:0]             s1_mlog_q;
  pass_t                          s1_q;
  prod_t [       1:0][NT_MAX-1:0] s1_px_d;
  prod_t [       1:0][NT_MAX-1:0] s1_py_d;
  prod_t [       1:0][NT_MAX-1:0] s1_px_q;
  prod_t [       1:0][NT_MAX-1:0] s1_py_q;

  always_comb begin
    for (int unsigned j = 0; j < NT_MAX; j++) begin
      // Only the columns right of the diagonal enter a product. The user holds row_i until the
      // vector's last pair is accepted, so every pair's products read it (no copy is kept).
      if (j > ROW) begin
        cur_cx[j] = signed'(row_i.cx[j]);
        cur_cy[j] = signed'(row_i.cy[j]);
      end else begin
        cur_cx[j] = '0;
        cur_cy[j] = '0;
      end
    end
  end

  // The input paths are complete to the level above: no symbol below layer ROW is decided, nor
  // the real part of layer ROW on its imaginary row. Those fields are driven 0 here, so the
  // pipeline keeps no flops for them.
  vtm_dp_pair_t in_pair;

  always_comb begin
    in_pair = in_pair_i;
    for (int unsigned e = 0; e < 2; e++) begin
      for (int unsigned j = 0; j + 1 <= ROW; j++) begin
        in_pair.path[e].sym[j] = '0;
      end
      if (IS_IM) begin
        in_pair.path[e].sym[ROW].re = '0;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      for (int unsigned j = 0; j < NT_MAX; j++) begin
        if (j > ROW) begin
          if (IS_IM) begin
            s1_px_d[e][j] = mul_sym(cur_cx[j], in_pair.path[e].sym[j].im);
            s1_py_d[e][j] = mul_sym(cur_cy[j], in_pair.path[e].sym[j].re);
          end else begin
            s1_px_d[e][j] = mul_sym(cur_cx[j], in_pair.path[e].sym[j].re);
            s1_py_d[e][j] = mul_sym(cur_cy[j], -in_pair.path[e].sym[j].im);
          end
        end else begin
          s1_px_d[e][j] = '0;
          s1_py_d[e][j] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[1]) begin
      s1_q.first <= first_q;
      s1_q.pair  <= in_pair;
      s1_px_q    <= s1_px_d;
      s1_py_q    <= s1_py_d;
    end
    if (stg_load[1] && first_q) begin
      s1_zp_q   <= signed'(row_i.zp);
      s1_d_q    <= row_i.dmul[1][RZ_W-2:0];
      s1_mlog_q <= row_i.mlog;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: L = z - sum of the products (exact in L_W bits), and the multiples j d
  // (j = 1 .. M/2-1) of the vector's diagonal by shift-add (stage 1 keeps d only).
  // ---------------------------------------------------------------------------------------------
  pass_t          s2_q;
  lval_t [   1:0] s2_l_d;
  lval_t [   1:0] s2_l_q;
  jd_t   [JD_N:1] s2_jd_d;
  jd_t   [JD_N:1] s2_jd_q;  // j d: thresholds 2j d, and d = s2_jd_q[1]
  logic  [   1:0] s2_mlog_q;

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      s2_l_d[e] = lval_t'(s1_zp_q);
      for (int unsigned j = 0; j < NT_MAX; j++) begin
        s2_l_d[e] = s2_l_d[e] - lval_t'(s1_px_q[e][j]) - lval_t'(s1_py_q[e][j]);
      end
    end
  end

  always_comb begin
    jd_t d;
    jd_t jd[8];
    d     = jd_t'(s1_d_q);
    jd[0] = '0;
    jd[1] = d;
    jd[2] = d << 1;
    jd[3] = (d << 1) + d;
    jd[4] = d << 2;
    jd[5] = (d << 2) + d;
    jd[6] = ((d << 1) + d) << 1;
    jd[7] = (d << 3) - d;
    for (int unsigned j = 1; j <= JD_N; j++) begin
      s2_jd_d[j] = jd[j];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[2]) begin
      s2_q   <= s1_q;
      s2_l_q <= s2_l_d;
    end
    if (stg_load[2] && s1_q.first) begin
      s2_jd_q   <= s2_jd_d;
      s2_mlog_q <= s1_mlog_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: slicer and e1. The slicer of the specification, c1 = -(M-1) + 2 #{k in -(M/2-1) ..
  // M/2-1 : L >= 2k d}, is symmetric: for L >= 0, c1 = 1 + 2 #{j >= 1 : L >= 2j d}; for L < 0,
  // c1 = -(1 + 2 #{j >= 1 : |L| > 2j d}), and |L| > 2j d is a >= 2j d with a = -L - 1 = ~L. So
  // one ones' complement a of L (a = L for L >= 0) and the M/2-1 comparisons a >= 2j d
  // (j = 1 .. M/2-1, the others forced 0) give |c1|: the flags form a thermometer (d >= 0)
  // whose one-hot edge j gives |c1| = 2j + 1 and selects t = 2j d (t = 0 for j = 0). With
  // f = a - t - d (one three-input add; f >= -d, exact in MW bits), e1 = L - c1 d is f for
  // L >= 0 and -f - 1 = ~f for L < 0. |e1| is kept as its ones' complement magnitude v (e1 for
  // e1 >= 0, ~e1 otherwise), which is f or ~f by the sign of f alone, with neg = (e1 < 0) =
  // sign(f) XOR (L < 0); so |e1| = v + neg without a negation: u = min(v + neg, 2^15 - 1)
  // saturates when v >= 2^15 - neg, and the square of stage 4 is v^2 + neg (2v + 1) =
  // (v + neg)^2 otherwise.
  // ---------------------------------------------------------------------------------------------
  pass_t                   s3_q;
  vtm_sym_t [1:0]          s3_c1_d;
  vtm_sym_t [1:0]          s3_c1_q;
  logic     [1:0][U_W-1:0] s3_v_d;
  logic     [1:0][U_W-1:0] s3_v_q;
  logic     [1:0]          s3_neg_d;
  logic     [1:0]          s3_neg_q;
  logic     [1:0]          s3_sat_d;
  logic     [1:0]          s3_sat_q;

  always_comb begin
    logic [   HALF:0] tm;  // tm[j] = (a >= 2j d), tm[0] = 1, tm[M/2] = 0
    logic [ HALF-1:0] oh;  // one-hot |c1| = 2j + 1
    logic [CNT_W-1:0] mhalf;
    logic             neg_l;  // L < 0
    logic [  L_W-2:0] a;  // L for L >= 0, -L - 1 for L < 0
    logic [SYM_W-1:0] cm;  // |c1|
    logic [  L_W-2:0] t;  // 2j d at the edge
    logic [   MW-1:0] f;
    logic [   MW-1:0] v;
    mhalf = CNT_ONE << s2_mlog_q;
    for (int unsigned e = 0; e < 2; e++) begin
      neg_l = (s2_l_q[e] < 0);
      a     = unsigned'(s2_l_q[e][L_W-2:0]) ^ {(L_W - 1) {neg_l}};
      tm    = '0;
      tm[0] = 1'b1;
      for (int unsigned j = 1; j < HALF; j++) begin
        tm[j] = (CNT_W'(j) < mhalf) && (a >= {(L_W - 2 - JD_W)'(0), s2_jd_q[j], 1'b0});
      end
      cm = '0;
      t  = '0;
      for (int unsigned j = 0; j < HALF; j++) begin
        oh[j] = tm[j] & ~tm[j+1];
        if (oh[j]) begin
          cm = cm | SYM_W'(2 * j + 1);
          if (j > 0) begin
            t = t | {(L_W - 2 - JD_W)'(0), s2_jd_q[j], 1'b0};
          end
        end
      end
      s3_c1_d[e]  = neg_l ? -signed'(cm) : signed'(cm);
      f           = MW'(a) - MW'(t) - MW'(s2_jd_q[1]);
      v           = f ^ {MW{f[MW-1]}};
      s3_neg_d[e] = f[MW-1] ^ neg_l;
      // |e1| > 2^15 - 1: v >= 2^15, or v = 2^15 - 1 with neg.
      s3_sat_d[e] = (|v[MW-1:U_W]) | (s3_neg_d[e] & (&v[U_W-1:0]));
      s3_v_d[e]   = v[U_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[3]) begin
      s3_q     <= s2_q;
      s3_c1_q  <= s3_c1_d;
      s3_v_q   <= s3_v_d;
      s3_neg_q <= s3_neg_d;
      s3_sat_q <= s3_sat_d;
    end
  end

  // The tap: the pair of stage 3 with c1 at layer ROW (its bits are final; the PED is not).
  always_comb begin
    tap_pair_o = s3_q.pair;
    for (int unsigned e = 0; e < 2; e++) begin
      if (IS_IM) begin
        tap_pair_o.path[e].sym[ROW].im = s3_c1_q[e];
      end else begin
        tap_pair_o.path[e].sym[ROW].re = s3_c1_q[e];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: squares of the saturated magnitudes (15 x 15 bits), as one multiply-add.
  // ---------------------------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  pass_t                    s4_q;  // no row constant is sampled after stage 3
  // verilator lint_on UNUSEDSIGNAL
  vtm_sym_t [1:0]           s4_c1_q;
  logic     [1:0][SQ_W-1:0] s4_sq_d;
  logic     [1:0][SQ_W-1:0] s4_sq_q;
  localparam logic [SQ_W-1:0] SQ_SAT = SQ_W'(U_MAX) * SQ_W'(U_MAX);

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      logic [SQ_W-1:0] lin;
      lin = s3_neg_q[e] ? SQ_W'({s3_v_q[e], 1'b1}) : '0;
      if (s3_sat_q[e]) begin
        s4_sq_d[e] = SQ_SAT;
      end else begin
        s4_sq_d[e] = SQ_W'(s3_v_q[e]) * SQ_W'(s3_v_q[e]) + lin;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[4]) begin
      s4_q    <= s3_q;
      s4_c1_q <= s3_c1_q;
      s4_sq_q <= s4_sq_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 5: PEDs and the new symbol at layer ROW.
  // ---------------------------------------------------------------------------------------------
  vtm_dp_pair_t s5_d;
  vtm_dp_pair_t s5_q;

  always_comb begin
    s5_d = s4_q.pair;
    for (int unsigned e = 0; e < 2; e++) begin
      s5_d.path[e].ped = kb_ped_add(s4_q.pair.path[e].ped, s4_sq_q[e]);
      if (IS_IM) begin
        s5_d.path[e].sym[ROW].im = s4_c1_q[e];
      end else begin
        s5_d.path[e].sym[ROW].re = s4_c1_q[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[5]) begin
      s5_q <= s5_d;
    end
  end

  assign out_valid_o = stg_valid_q[NSTG];
  assign out_pair_o  = s5_q;

endmodule
