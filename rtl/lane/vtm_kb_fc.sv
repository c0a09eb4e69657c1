// vtm_kb_fc: first-child (FC) block of one tree level.
// Function: for each parent, the interference-cancelled value L of the level's row (shift-add
//   products of the row coefficients with the parent's symbols, no multiplier), the first child
//   c1 by comparing L with the multiples 2k * d (no divide; a value on a threshold rounds up),
//   e1 = L - d * c1 and the Schnorr-Euchner (SE) direction, then the next LOOKAHEAD children
//   in SE order with their PEDs, the child after those (its saturated |e|) and the SE frontier
//   behind it; every PED is sat(parent PED + (min(|e|, 2^15-1)^2 + 2^9) >> 10, 2^20-1).
//   Each pipeline stage keeps the part of the row (vtm_kb_row) that it or a later stage reads
//   for its vector, loaded with the vector's first parent: of the diagonal, stage 1 keeps d and
//   stage 2 the multiples j * d, made from it once per vector (no table of negated multiples).
// Latency: 5 cycles (products; L; slicer with the errors of every candidate and the one-hot
//   selection of e1 and the side steps; SE order, then the squares of c1 and of the two
//   children it picks; PEDs). Throughput: one parent per cycle.
// Handshakes: valid/ready in and out; in_ready_o = out_ready_i or a free pipeline stage
//   (combinational through the stages). HOLD_ROW = 1: row_i is read with the first parent only
//   (the block keeps it for the later ones); 0: row_i holds the vector's row with every parent.
module vtm_kb_fc
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned ROW      = 0,
    parameter bit          IS_IM    = 1'b1,
    parameter vtm_mod_e    MOD_MAX  = MOD_QAM256,
    parameter bit          HOLD_ROW = 1'b1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Parents and the row of their vector (with HOLD_ROW read with the first parent only)
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  vtm_kb_par_t in_par_i,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_kb_row_t row_i,        // of the multiples only dmul[1] = d is read
    // verilator lint_on UNUSEDSIGNAL
    // First children with their lookahead, in parent order
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output vtm_kb_ent_t out_ent_o,
    output logic        out_last_o
);

  localparam int unsigned MLOG_MAX = int'(MOD_MAX);
  localparam int unsigned MMAX = 2 << MLOG_MAX;  // largest M (levels per real dimension)
  localparam int unsigned HALF = MMAX / 2;
  localparam int unsigned NSTG = 5;
  localparam int unsigned JMAX = LOOKAHEAD + 2;  // side steps the SE order can reach here
  localparam int unsigned CNT_W = $clog2(MMAX);
  localparam int unsigned D_W = KB_D_W;
  localparam int unsigned ONES_W = $clog2(2 * NT_MAX + 1);

  if (ROW >= NT_MAX) begin : gen_row_check
    $error("vtm_kb_fc: ROW must be below NT_MAX");
  end
  if (LOOKAHEAD != 2) begin : gen_la_check
    $error("vtm_kb_fc: the SE selection is written for LOOKAHEAD = 2");
  end

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [L_W-1:0] lval_t;
  typedef logic signed [MAG_W-1:0] eval_t;  // errors and their sums, exact

  // u = min(x + 1, U_MAX) with x + 1 taken modulo 2^MAG_W (x all ones gives 0), without the
  // MAG_W-bit increment: x + 1 > U_MAX unless x >= U_MAX fails or x is all ones.
  function automatic logic [U_W-1:0] sat_inc_u(logic [MAG_W-1:0] x);
    if (&x) begin
      return '0;
    end else if (x >= MAG_W'(U_MAX)) begin
      return U_W'(U_MAX);
    end else begin
      return x[U_W-1:0] + U_W'(1'b1);
    end
  endfunction

  // A multiple j * d (unsigned) as a non-negative eval_t.
  function automatic eval_t mag_of(logic [DMUL_W-1:0] m);
    return eval_t'(signed'({1'b0, m}));
  endfunction

  // Shift-add product of a coefficient with the magnitude of an odd symbol (the thesis, section
  // 4.4.1, MU): |s| * c = c + 2c * b0 + 4c * b1 + 8c * b2 with (|s| - 1) / 2 = {b2, b1, b0}. A
  // zero symbol (not decided) gives 0. The sign of s is applied in stage 2.
  function automatic prod_t mul_mag(logic signed [RZ_W-1:0] c, vtm_sym_t s);
    prod_t       cc;
    prod_t       acc;
    logic  [2:0] b;
    b   = 3'(unsigned'((s < 0) ? -s : s) >> 1);
    cc  = prod_t'(c);
    acc = cc + (b[0] ? (cc <<< 1) : prod_t'(0));
    acc = acc + (b[1] ? (cc <<< 2) : prod_t'(0)) + (b[2] ? (cc <<< 3) : prod_t'(0));
    return (s == 0) ? prod_t'(0) : acc;
  endfunction

  // Symbol j steps from c1 upward (up = 1) or downward: c1 +- 2j.
  function automatic vtm_sym_t se_sym(vtm_sym_t c1, logic up, logic [2:0] j);
    vtm_sym_t j2;
    j2 = vtm_sym_t'({j, 1'b0});
    return up ? (c1 + j2) : (c1 - j2);
  endfunction

  // Fields every stage passes on.
  typedef struct packed {
    logic                     first;
    logic                     last;
    logic [RANK_W-1:0]        rank;
    logic [PED_W-1:0]         ped_par;
    vtm_csym_t [NT_MAX-1:ROW] path;     // the layers below ROW are not decided (0)
  } pass_t;

  // A product's term of L = z - sum of s * c: -(s * c) = |s| c for s < 0 and ~(|s| c) + 1 for
  // s > 0. Stage 1 keeps |s| c or its complement, and the number of the + 1s.
  typedef struct packed {
    pass_t              p;
    prod_t [NT_MAX-1:0] tx;
    prod_t [NT_MAX-1:0] ty;
    logic [ONES_W-1:0]  ones;  // products with s > 0
  } s1_t;

  typedef struct packed {
    pass_t p;
    lval_t l;
  } s2_t;

  typedef struct packed {
    pass_t                         p;
    vtm_sym_t                      c1;
    logic                          dir_up;   // toward side is +2 (e1 >= 0)
    logic [U_W-1:0]                u1;
    logic [LOOKAHEAD:1][U_W-1:0]   u_up;     // saturated |e| of step j above c1
    logic [LOOKAHEAD:1][U_W-1:0]   u_dn;     // saturated |e| of step j below c1
    logic [LOOKAHEAD:1][MAG_W-1:0] nmag_up;  // |e| - 1 of step j above c1 (one's complement)
    logic [LOOKAHEAD:1]            none_up;  // no candidate j steps above c1 (|e| taken as 0)
    logic [LOOKAHEAD:1][MAG_W-1:0] mag_dn;   // |e| of step j below c1
  } s3_t;

  typedef struct packed {
    pass_t                          p;
    vtm_sym_t                       c1;
    logic [SQ_W-1:0]                sq1;
    logic [LOOKAHEAD-1:0]           la_ok;
    vtm_sym_t [LOOKAHEAD-1:0]       la_sym;
    logic [LOOKAHEAD-1:0][SQ_W-1:0] la_sq;
    logic                           nx_ok;
    vtm_sym_t                       nx_sym;
    logic [U_W-1:0]                 nx_u;
    vtm_kb_se_t                     se;      // its |e| fields unused: se_mag holds them
    logic [1:0][MAG_W-1:0]          se_mag;  // the frontier's |e|, toward [0] and away [1]
  } s4_t;

  // ---------------------------------------------------------------------------------------------
  // Pipeline control: stage k loads when it is empty or its content moves on.
  // ---------------------------------------------------------------------------------------------
  logic [NSTG:0] stg_valid;  // stg_valid[0] = input
  logic [NSTG:0] stg_ready;  // stg_ready[k]: stage k can take a new item
  logic [NSTG:1] stg_load;
  logic [NSTG:1] stg_valid_q;

  assign stg_valid[0] = in_valid_i;
  assign stg_ready[0] = stg_ready[1];
  for (genvar k = 1; k <= NSTG; k++) begin : gen_ctl
    assign stg_valid[k] = stg_valid_q[k];
    if (k == NSTG) begin : gen_last
      assign stg_ready[k] = ~stg_valid_q[k] | out_ready_i;
    end else begin : gen_mid
      assign stg_ready[k] = ~stg_valid_q[k] | stg_ready[k+1];
    end
    assign stg_load[k] = stg_valid[k-1] & stg_ready[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_valid_q <= '0;
    end else begin
      for (int unsigned k = 1; k <= NSTG; k++) begin
        if (stg_ready[k]) begin
          stg_valid_q[k] <= stg_valid[k-1];
        end
      end
    end
  end

  assign in_ready_o = stg_ready[0];

  // ---------------------------------------------------------------------------------------------
  // Row constants. Stage 1 reads the coefficients, stage 2 z, stage 3 the multiples j * d,
  // stage 4 4 d and the constellation. A stage keeps, for the vector of the parent it holds, what
  // it and the later stages read (loaded with the vector's first parent), so the parents of
  // consecutive vectors follow each other with no gap: stage 1 d, stage 2 the multiples made from
  // it, stage 3 4 d.
  // ---------------------------------------------------------------------------------------------
  vtm_coef_t [NT_MAX-1:0]             cur_cx;
  vtm_coef_t [NT_MAX-1:0]             cur_cy;
  vtm_coef_t                          cur_zp;
  logic      [   D_W-1:0]             cur_d;
  logic      [       1:0]             cur_mlog;
  vtm_coef_t                          s1_zp_q;
  logic      [   D_W-1:0]             s1_d_q;  // d; its multiples are made for stage 2
  logic      [       1:0]             s1_mlog_q;
  logic      [  MMAX-1:1][DMUL_W-1:0] s2_dmul_q;  // j * d, j = 1 .. MMAX-1
  logic      [       1:0]             s2_mlog_q;
  logic      [       1:0]             s3_mlog_q;
  logic      [DMUL_W-1:0]             s3_d4_q;  // 4 d, for the steps beyond the second

  if (HOLD_ROW) begin : gen_hold
    vtm_coef_t [NT_MAX-1:0] row_cx_q;
    vtm_coef_t [NT_MAX-1:0] row_cy_q;
    vtm_coef_t              row_zp_q;
    logic      [   D_W-1:0] row_d_q;
    logic      [       1:0] row_mlog_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_i && in_ready_o && in_par_i.first) begin
        row_cx_q   <= row_i.cx;
        row_cy_q   <= row_i.cy;
        row_zp_q   <= row_i.zp;
        row_d_q    <= D_W'(row_i.dmul[1]);
        row_mlog_q <= row_i.mlog;
      end
    end

    // The first parent uses the row at the input; later parents the sampled one.
    always_comb begin
      if (in_par_i.first) begin
        cur_cx   = row_i.cx;
        cur_cy   = row_i.cy;
        cur_zp   = row_i.zp;
        cur_d    = D_W'(row_i.dmul[1]);
        cur_mlog = row_i.mlog;
      end else begin
        cur_cx   = row_cx_q;
        cur_cy   = row_cy_q;
        cur_zp   = row_zp_q;
        cur_d    = row_d_q;
        cur_mlog = row_mlog_q;
      end
    end
  end else begin : gen_direct
    assign cur_cx   = row_i.cx;
    assign cur_cy   = row_i.cy;
    assign cur_zp   = row_i.zp;
    assign cur_d    = D_W'(row_i.dmul[1]);
    assign cur_mlog = row_i.mlog;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: products r * symbol as terms of L (see s1_t), no negation of a coefficient.
  // ---------------------------------------------------------------------------------------------
  s1_t s1_d;
  s1_t s1_q;

  always_comb begin
    vtm_sym_t sx;
    vtm_sym_t sy;
    prod_t    qx;
    prod_t    qy;
    s1_d.p.first   = in_par_i.first;
    s1_d.p.last    = in_par_i.last;
    s1_d.p.rank    = in_par_i.rank;
    s1_d.p.ped_par = in_par_i.ped;
    s1_d.p.path    = in_par_i.path[NT_MAX-1:ROW];
    s1_d.tx   = '0;
    s1_d.ty   = '0;
    s1_d.ones = '0;
    for (int unsigned j = 0; j < NT_MAX; j++) begin
      if (j > ROW) begin
        // Imaginary row: x * b + y * a; real row: x * a + y * (-b).
        sx         = IS_IM ? in_par_i.path[j].im : in_par_i.path[j].re;
        sy         = IS_IM ? in_par_i.path[j].re : -in_par_i.path[j].im;
        qx         = mul_mag(cur_cx[j], sx);
        qy         = mul_mag(cur_cy[j], sy);
        s1_d.tx[j] = (sx > 0) ? ~qx : qx;
        s1_d.ty[j] = (sy > 0) ? ~qy : qy;
        s1_d.ones  = s1_d.ones + ONES_W'(sx > 0) + ONES_W'(sy > 0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[1]) begin
      s1_q <= s1_d;
    end
    if (stg_load[1] && in_par_i.first) begin
      s1_zp_q   <= cur_zp;
      s1_d_q    <= cur_d;
      s1_mlog_q <= cur_mlog;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: L = z - sum of the products = z + sum of the terms + ones (exact in L_W bits).
  // ---------------------------------------------------------------------------------------------
  s2_t s2_d;
  s2_t s2_q;

  always_comb begin
    lval_t acc;
    acc = lval_t'(s1_zp_q) + lval_t'(s1_q.ones);
    for (int unsigned j = 0; j < NT_MAX; j++) begin
      acc = acc + lval_t'(s1_q.tx[j]) + lval_t'(s1_q.ty[j]);
    end
    s2_d.p = s1_q.p;
    s2_d.l = acc;
  end

  // The multiples j * d of the vector's clamped diagonal, made once per vector (with its first
  // parent) from the d that stage 1 holds.
  // verilator lint_off UNUSEDSIGNAL
  logic [MULT_N-1:0][DMUL_W-1:0] s2_dmul_d;  // 0 * d and the multiples above M_MAX - 1 unused
  // verilator lint_on UNUSEDSIGNAL

  assign s2_dmul_d = kb_dmul(s1_d_q);

  always_ff @(posedge clk_i) begin
    if (stg_load[2]) begin
      s2_q <= s2_d;
    end
    if (stg_load[2] && s1_q.p.first) begin
      s2_dmul_q <= s2_dmul_d[MMAX-1:1];
      s2_mlog_q <= s1_mlog_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: slicer and errors in parallel. The threshold flags t(k) = (L >= 2k d) form a
  // thermometer (d >= 0), so c1 = 2k + 1 is the one place with t(k) = 1 and t(k+1) = 0; the
  // error e = L - c d of every odd c is formed beside the compares (one add of L with the
  // multiple m = |c| d; for k < 0, t(k) is the sign of L + m) and the one-hot c1 selects e1 and
  // the errors of the first two steps on each side (stage 4 makes steps 3 and 4 from them). Below c1 (c < c1, e >= 0) |e| = e; above c1
  // (c > c1, e < 0) |e| = c d - L = ~e + 1, so the step keeps ~e and the + 1 is added where the
  // value is used: in the saturation here (u = min(~e + 1, U_MAX)) and before the SE order in
  // stage 4. All in MAG_W bits, modulo 2^MAG_W as c d - L. Thresholds with |k| >= M/2 are forced.
  // ---------------------------------------------------------------------------------------------
  s3_t s3_d;
  s3_t s3_q;

  always_comb begin
    logic     [   MMAX:0]            tk;  // t(k) at index k + HALF
    logic     [ MMAX-1:0]            oh;  // one-hot c1, index (c1 + MMAX - 1) / 2
    logic     [ MMAX-1:0][MAG_W-1:0] pe;  // L - c d (two's complement)
    logic     [MAG_W-1:0]            e1;
    logic     [  CNT_W:0]            mhalf;
    logic     [MAG_W-1:0]            sum_k;
    logic                            e1neg;
    vtm_sym_t                        c1;
    mhalf = (CNT_W + 1)'(1'b1) << s2_mlog_q;
    sum_k = '0;
    tk    = '0;
    tk[0] = 1'b1;
    for (int unsigned x = 1; x < MMAX; x++) begin
      // k = x - HALF
      if (((x < HALF) ? (CNT_W + 1)'(HALF - x) : (CNT_W + 1)'(x - HALF)) >= mhalf) begin
        tk[x] = (x < HALF);
      end else if (x > HALF) begin
        tk[x] = (eval_t'(s2_q.l) >= mag_of(s2_dmul_q[2*(x-HALF)]));
      end else if (x < HALF) begin
        sum_k = unsigned'(eval_t'(s2_q.l) + mag_of(s2_dmul_q[2*(HALF-x)]));
        tk[x] = ~sum_k[MAG_W-1];
      end else begin
        tk[x] = (s2_q.l >= lval_t'(0));
      end
    end
    for (int unsigned i = 0; i < MMAX; i++) begin
      // Odd symbol c = 2i - (MMAX - 1).
      oh[i] = tk[i] & ~tk[i+1];
      if (i >= HALF) begin
        pe[i] = unsigned'(eval_t'(s2_q.l) - mag_of(s2_dmul_q[2*i-MMAX+1]));
      end else begin
        pe[i] = unsigned'(eval_t'(s2_q.l) + mag_of(s2_dmul_q[MMAX-1-2*i]));
      end
    end
    c1           = '0;
    e1           = '0;
    s3_d.nmag_up = '0;
    s3_d.none_up = '0;
    s3_d.mag_dn  = '0;
    for (int unsigned i = 0; i < MMAX; i++) begin
      if (oh[i]) begin
        c1 = c1 | vtm_sym_t'(2 * i + 1 - MMAX);
        e1 = e1 | pe[i];
      end
      for (int unsigned j = 1; j <= LOOKAHEAD; j++) begin
        if (oh[i] && (i + j < MMAX)) begin
          s3_d.nmag_up[j] = s3_d.nmag_up[j] | ~pe[i+j];
        end
        if (oh[i] && (i + j >= MMAX)) begin
          s3_d.none_up[j] = 1'b1;
        end
        if (oh[i] && (i >= j)) begin
          s3_d.mag_dn[j] = s3_d.mag_dn[j] | pe[i-j];
        end
      end
    end
    e1neg       = e1[MAG_W-1];
    s3_d.p      = s2_q.p;
    s3_d.c1     = c1;
    s3_d.dir_up = ~e1neg;
    s3_d.u1     = e1neg ? sat_inc_u(~e1) : kb_sat_u(e1);
    for (int unsigned j = 1; j <= LOOKAHEAD; j++) begin
      s3_d.u_up[j] = s3_d.none_up[j] ? '0 : sat_inc_u(s3_d.nmag_up[j]);
      s3_d.u_dn[j] = kb_sat_u(s3_d.mag_dn[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[3]) begin
      s3_q <= s3_d;
    end
    if (stg_load[3] && s2_q.p.first) begin
      s3_mlog_q <= s2_mlog_q;
      s3_d4_q   <= s2_dmul_q[1] << 2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: the Schnorr-Euchner order of the next children (kb_se_pick: alternate sides,
  // starting toward, one side only when the other has left Omega): c2, c3 (lookahead) with the
  // squares of their saturated |e|, c4 (nx) with its saturated |e|, and the frontier behind it;
  // beside the order the square of c1's saturated |e|.
  // ---------------------------------------------------------------------------------------------
  s4_t s4_d;
  s4_t s4_q;

  always_comb begin
    logic     [LOOKAHEAD:1][  U_W-1:0] u_tw;
    logic     [LOOKAHEAD:1][  U_W-1:0] u_aw;
    logic     [     JMAX:1][MAG_W-1:0] mag_up;  // |e| of step j above c1
    logic     [     JMAX:1][MAG_W-1:0] mag_dn;  // |e| of step j below c1
    logic     [     JMAX:1][MAG_W-1:0] mag_tw;
    logic     [     JMAX:1][MAG_W-1:0] mag_aw;
    logic     [    SYM_W:0]            mm1;
    logic     [    SYM_W:0]            c1_off;
    logic     [ LEFT_W-1:0]            left_up;
    logic     [ LEFT_W-1:0]            left_dn;
    logic                              side_aw;
    logic     [ LEFT_W-1:0]            lt;
    logic     [ LEFT_W-1:0]            la;
    logic     [        2:0]            jt;
    logic     [        2:0]            ja;
    logic     [        1:0]            pick;
    vtm_sym_t                          sym;
    logic     [  MAG_W-1:0]            mag;
    logic     [    U_W-1:0]            u;
    logic                              ok;
    for (int unsigned j = 1; j <= LOOKAHEAD; j++) begin
      u_tw[j] = s3_q.dir_up ? s3_q.u_up[j] : s3_q.u_dn[j];
      u_aw[j] = s3_q.dir_up ? s3_q.u_dn[j] : s3_q.u_up[j];
    end
    // |e| of the steps on both sides: steps 1 and 2 from stage 3, steps 3 and 4 two steps
    // further out, where |e| has grown by 4 d (|e| = |L - c d| is linear in c on each side). A
    // step outside Omega has a value too, which nothing reads (its side's steps left are 0).
    for (int unsigned j = 1; j <= JMAX; j++) begin
      if (j <= LOOKAHEAD) begin
        mag_up[j] = s3_q.none_up[j] ? '0 : s3_q.nmag_up[j] + MAG_W'(1'b1);
        mag_dn[j] = s3_q.mag_dn[j];
      end else begin
        mag_up[j] = mag_up[j-LOOKAHEAD] + MAG_W'(s3_d4_q);
        mag_dn[j] = mag_dn[j-LOOKAHEAD] + MAG_W'(s3_d4_q);
      end
      mag_tw[j] = s3_q.dir_up ? mag_up[j] : mag_dn[j];
      mag_aw[j] = s3_q.dir_up ? mag_dn[j] : mag_up[j];
    end
    // Steps inside Omega above and below c1.
    mm1         = ((SYM_W + 1)'(2'd2) << s3_mlog_q) - (SYM_W + 1)'(1'b1);
    c1_off      = unsigned'((SYM_W + 1)'(s3_q.c1));
    left_up     = LEFT_W'((mm1 - c1_off) >> 1);
    left_dn     = LEFT_W'((mm1 + c1_off) >> 1);
    side_aw     = 1'b0;
    lt          = s3_q.dir_up ? left_up : left_dn;
    la          = s3_q.dir_up ? left_dn : left_up;
    jt          = 3'd1;
    ja          = 3'd1;
    s4_d.p      = s3_q.p;
    s4_d.c1     = s3_q.c1;
    s4_d.sq1    = SQ_W'(s3_q.u1) * SQ_W'(s3_q.u1);
    s4_d.la_ok  = '0;
    s4_d.la_sym = '0;
    s4_d.la_sq  = '0;
    s4_d.nx_ok  = 1'b0;
    s4_d.nx_sym = '0;
    s4_d.nx_u   = '0;
    // The order works on the step counters only; each lookahead child's saturated |e| is
    // selected by it (steps 1 and 2 of either side) and then squared: three squares per parent.
    for (int unsigned n = 0; n <= LOOKAHEAD; n++) begin
      pick = kb_se_pick(side_aw, lt, la);
      ok   = pick[1];
      if (pick[0]) begin
        sym = se_sym(s3_q.c1, ~s3_q.dir_up, ja);
        mag = mag_aw[ja];
        u   = (ja == 3'd1) ? u_aw[1] : u_aw[2];
      end else begin
        sym = se_sym(s3_q.c1, s3_q.dir_up, jt);
        mag = mag_tw[jt];
        u   = (jt == 3'd1) ? u_tw[1] : u_tw[2];
      end
      if (ok) begin
        if (pick[0]) begin
          ja = ja + 3'd1;
          la = la - 1'b1;
        end else begin
          jt = jt + 3'd1;
          lt = lt - 1'b1;
        end
        side_aw = ~pick[0];
      end
      if (n < LOOKAHEAD) begin
        s4_d.la_ok[n]  = ok;
        s4_d.la_sym[n] = sym;
        s4_d.la_sq[n]  = SQ_W'(u) * SQ_W'(u);
      end else begin
        s4_d.nx_ok  = ok;
        s4_d.nx_sym = sym;
        s4_d.nx_u   = kb_sat_u(mag);
      end
    end
    s4_d.se.tw_up   = s3_q.dir_up;
    s4_d.se.side_aw = side_aw;
    s4_d.se.sym_tw  = se_sym(s3_q.c1, s3_q.dir_up, jt);
    s4_d.se.sym_aw  = se_sym(s3_q.c1, ~s3_q.dir_up, ja);
    s4_d.se.mag_tw  = '0;
    s4_d.se.mag_aw  = '0;
    s4_d.se_mag[0]  = mag_tw[jt];
    s4_d.se_mag[1]  = mag_aw[ja];
    s4_d.se.left_tw = lt;
    s4_d.se.left_aw = la;
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[4]) begin
      s4_q <= s4_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 5: PEDs, rounded and saturating; the frontier's |e| kept as min(|e|, 2^15) (kb_mags);
  // the entry for the sorter.
  // ---------------------------------------------------------------------------------------------
  vtm_kb_ent_t s5_d;
  vtm_kb_ent_t s5_q;
  logic        s5_last_q;

  always_comb begin
    s5_d.rank = s4_q.p.rank;
    s5_d.ped  = kb_ped_add(s4_q.p.ped_par, s4_q.sq1);
    s5_d.sym  = s4_q.c1;
    for (int unsigned n = 0; n < LOOKAHEAD; n++) begin
      s5_d.la[n].st  = s4_q.la_ok[n] ? LA_KNOWN : LA_NONE;
      s5_d.la[n].ped = kb_ped_add(s4_q.p.ped_par, s4_q.la_sq[n]);
      s5_d.la[n].sym = s4_q.la_sym[n];
    end
    s5_d.nx_valid  = s4_q.nx_ok;
    // The frontier with nx on its side (the side not preferred next): nx's symbol, its u as
    // the kept |e| (u < 2^15 - 1 is |e|; u = 2^15 - 1 gives the same u at every later step,
    // since |e| grows by 2 d per step) and the steps left with nx.
    s5_d.se        = s4_q.se;
    s5_d.se.mag_tw = kb_mags(s4_q.se_mag[0]);
    s5_d.se.mag_aw = kb_mags(s4_q.se_mag[1]);
    if (s4_q.se.side_aw) begin
      s5_d.se.sym_tw  = s4_q.nx_sym;
      s5_d.se.mag_tw  = MAGS_W'(s4_q.nx_u);
      s5_d.se.left_tw = s4_q.se.left_tw + LEFT_W'(1'b1);
    end else begin
      s5_d.se.sym_aw  = s4_q.nx_sym;
      s5_d.se.mag_aw  = MAGS_W'(s4_q.nx_u);
      s5_d.se.left_aw = s4_q.se.left_aw + LEFT_W'(1'b1);
    end
    s5_d.ped_par            = s4_q.p.ped_par;
    s5_d.path               = '0;
    s5_d.path[NT_MAX-1:ROW] = s4_q.p.path;
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[5]) begin
      s5_q      <= s5_d;
      s5_last_q <= s4_q.p.last;
    end
  end

  assign out_valid_o = stg_valid_q[NSTG];
  assign out_ent_o   = s5_q;
  assign out_last_o  = s5_last_q;

endmodule
