// vtm_dp_zf: zero-forcing (ZF) completion of chosen discarded paths by one tree level, two paths
//   per cycle.
// Function: each valid entry of a DP list pair is extended by its first child at the level of
//   row ROW (its imaginary row when IS_IM, else its real row): L = z - sum of the shift-add
//   products r * symbol, the slicer c1 = -(M-1) + 2 #{k : L >= 2k d}, e1 = L - d c1,
//   u = min(|e1|, 2^15 - 1) and PED = sat(PED + (u^2 + 2^9) >> 10, PED_MAX); c1 is written into
//   the path at layer ROW. Framing (valid, last, vid) passes unchanged; a pair without entries
//   (a vector with an empty list) passes as it is. The tap offers each pair from stage 3 with
//   its symbols complete and its PED not yet updated, for users that need only the bits.
// Latency: 5 cycles (products, L, slicer beside e1 and u, square, PED); the tap 3 cycles.
// Throughput: one pair per cycle.
// Handshakes: valid/ready in, out and tap; a pair leaves stage 3 only after the tap took it
//   (tie tap_ready_i to 1 when unused). in_ready_o depends on out_ready_i and tap_ready_i
//   through the stages (combinational). row_i belongs to the vector of the pair at the input
//   and is read with the vector's first pair (held by the user until its last pair is accepted).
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
  localparam int unsigned MW = MAG_W;  // |L| + 15 * 32767 < 2^23: e1 and -e1 never wrap

  if (ROW >= NT_MAX) begin : gen_row_check
    $error("vtm_dp_zf: ROW must be below NT_MAX");
  end

  typedef logic signed [L_W-1:0] lval_t;
  typedef logic signed [RZ_W-1:0] coef_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  localparam logic [CNT_W-1:0] CNT_ONE = 1;
  typedef logic signed [DMUL_W:0] cd_t;  // c * d, signed

  // Shift-add product of a coefficient with an odd symbol (the thesis, section 4.4.1, MU block):
  // |s| * c = c + 2c b0 + 4c b1 + 8c b2 with (|s| - 1) / 2 = {b2, b1, b0}, negated for s < 0.
  // A symbol 0 (not decided) gives 0.
  function automatic prod_t mul_sym(coef_t c, vtm_sym_t s);
    prod_t       cc;
    prod_t       acc;
    prod_t       zero;
    logic  [2:0] b;
    zero = '0;
    cc = (s < 0) ? -prod_t'(c) : prod_t'(c);
    b = 3'(unsigned'((s < 0) ? -s : s) >> 1);
    acc = cc + (b[0] ? (cc <<< 1) : zero) + (b[1] ? (cc <<< 2) : zero) + (b[2] ? (cc <<< 3) : zero);
    return (s == 0) ? zero : acc;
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
  coef_t [NT_MAX-1:0]             row_cx_q;
  coef_t [NT_MAX-1:0]             row_cy_q;
  coef_t [NT_MAX-1:0]             cur_cx;
  coef_t [NT_MAX-1:0]             cur_cy;
  coef_t                          s1_zp_q;
  logic  [MULT_N-1:0][DMUL_W-1:0] s1_dmul_q;
  logic  [       1:0]             s1_mlog_q;
  pass_t                          s1_q;
  prod_t [       1:0][NT_MAX-1:0] s1_px_d;
  prod_t [       1:0][NT_MAX-1:0] s1_py_d;
  prod_t [       1:0][NT_MAX-1:0] s1_px_q;
  prod_t [       1:0][NT_MAX-1:0] s1_py_q;

  always_ff @(posedge clk_i) begin
    if (stg_load[1] && first_q) begin
      row_cx_q <= cur_cx;
      row_cy_q <= cur_cy;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NT_MAX; j++) begin
      cur_cx[j] = first_q ? signed'(row_i.cx[j]) : row_cx_q[j];
      cur_cy[j] = first_q ? signed'(row_i.cy[j]) : row_cy_q[j];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      for (int unsigned j = 0; j < NT_MAX; j++) begin
        if (j > ROW) begin
          if (IS_IM) begin
            s1_px_d[e][j] = mul_sym(cur_cx[j], in_pair_i.path[e].sym[j].im);
            s1_py_d[e][j] = mul_sym(cur_cy[j], in_pair_i.path[e].sym[j].re);
          end else begin
            s1_px_d[e][j] = mul_sym(cur_cx[j], in_pair_i.path[e].sym[j].re);
            s1_py_d[e][j] = mul_sym(cur_cy[j], -in_pair_i.path[e].sym[j].im);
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
      s1_q.pair  <= in_pair_i;
      s1_px_q    <= s1_px_d;
      s1_py_q    <= s1_py_d;
    end
    if (stg_load[1] && first_q) begin
      s1_zp_q   <= signed'(row_i.zp);
      s1_dmul_q <= row_i.dmul;
      s1_mlog_q <= row_i.mlog;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: L = z - sum of the products (exact in L_W bits).
  // ---------------------------------------------------------------------------------------------
  pass_t                        s2_q;
  lval_t [     1:0]             s2_l_d;
  lval_t [     1:0]             s2_l_q;
  logic  [HALF-1:0][DMUL_W-1:0] s2_thr_q;  // 2k * d
  cd_t   [MMAX-1:0]             s2_cd_d;  // c * d for odd c, index (c + MMAX - 1) / 2
  cd_t   [MMAX-1:0]             s2_cd_q;
  logic  [     1:0]             s2_mlog_q;

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      s2_l_d[e] = lval_t'(s1_zp_q);
      for (int unsigned j = 0; j < NT_MAX; j++) begin
        s2_l_d[e] = s2_l_d[e] - lval_t'(s1_px_q[e][j]) - lval_t'(s1_py_q[e][j]);
      end
    end
    for (int unsigned n = 0; n < MMAX; n++) begin
      if (n >= HALF) begin
        s2_cd_d[n] = cd_t'({1'b0, s1_dmul_q[2*n-MMAX+1]});
      end else begin
        s2_cd_d[n] = -cd_t'({1'b0, s1_dmul_q[MMAX-1-2*n]});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[2]) begin
      s2_q   <= s1_q;
      s2_l_q <= s2_l_d;
    end
    if (stg_load[2] && s1_q.first) begin
      for (int unsigned k = 0; k < HALF; k++) begin
        s2_thr_q[k] <= s1_dmul_q[2*k];
      end
      s2_cd_q   <= s2_cd_d;
      s2_mlog_q <= s1_mlog_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: slicer and e1 in parallel (as in vtm_kb_fc). The threshold flags t(k) = (L >= 2k d)
  // form a thermometer (d >= 0), so c1 = 2k + 1 is the one place with t(k) = 1 and t(k+1) = 0,
  // which is c1 = -(M-1) + 2 #{k in -(M/2-1) .. M/2-1 : L >= 2k d}. Beside the compares the
  // errors L - c d and c d - L of every odd c are formed; the one-hot c1 selects |e1| and its
  // saturation u = min(|e1|, 2^15 - 1). Thresholds with |k| >= M/2 are forced.
  // ---------------------------------------------------------------------------------------------
  pass_t                   s3_q;
  vtm_sym_t [1:0]          s3_c1_d;
  vtm_sym_t [1:0]          s3_c1_q;
  logic     [1:0][U_W-1:0] s3_u_d;
  logic     [1:0][U_W-1:0] s3_u_q;

  always_comb begin
    logic        [   MMAX:0] tk;  // t(k) at index k + HALF
    logic        [ MMAX-1:0] oh;  // one-hot c1, index (c1 + MMAX - 1) / 2
    logic signed [   MW-1:0] lx;
    logic signed [   MW-1:0] mx;
    logic signed [   MW-1:0] pe;  // L - c d
    logic signed [   MW-1:0] ne;  // c d - L
    logic        [   MW-1:0] mag;
    logic        [CNT_W-1:0] mhalf;
    lval_t                   thr;
    mhalf = CNT_ONE << s2_mlog_q;
    for (int unsigned e = 0; e < 2; e++) begin
      tk       = '0;
      tk[0]    = 1'b1;
      tk[HALF] = (s2_l_q[e] >= 0);
      for (int unsigned k = 1; k < HALF; k++) begin
        thr = lval_t'(s2_thr_q[k]);
        if (CNT_W'(k) < mhalf) begin
          tk[HALF+k] = (s2_l_q[e] >= thr);
          tk[HALF-k] = (s2_l_q[e] >= -thr);
        end else begin
          tk[HALF+k] = 1'b0;
          tk[HALF-k] = 1'b1;
        end
      end
      s3_c1_d[e] = '0;
      mag        = '0;
      lx         = MW'(s2_l_q[e]);
      for (int unsigned i = 0; i < MMAX; i++) begin
        oh[i] = tk[i] & ~tk[i+1];
        mx    = MW'(s2_cd_q[i]);
        pe    = lx - mx;
        ne    = mx - lx;
        if (oh[i]) begin
          s3_c1_d[e] = s3_c1_d[e] | vtm_sym_t'(2 * i + 1 - MMAX);
          mag        = mag | unsigned'(pe[MW-1] ? ne : pe);
        end
      end
      s3_u_d[e] = kb_sat_u(mag);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_load[3]) begin
      s3_q    <= s2_q;
      s3_c1_q <= s3_c1_d;
      s3_u_q  <= s3_u_d;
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
  // Stage 4: squares of the saturated magnitudes (15 x 15 bits).
  // ---------------------------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  pass_t                    s4_q;  // no row constant is sampled after stage 3
  // verilator lint_on UNUSEDSIGNAL
  vtm_sym_t [1:0]           s4_c1_q;
  logic     [1:0][SQ_W-1:0] s4_sq_q;

  always_ff @(posedge clk_i) begin
    if (stg_load[4]) begin
      s4_q    <= s3_q;
      s4_c1_q <= s3_c1_q;
      for (int unsigned e = 0; e < 2; e++) begin
        s4_sq_q[e] <= SQ_W'(s3_u_q[e]) * SQ_W'(s3_u_q[e]);
      end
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
