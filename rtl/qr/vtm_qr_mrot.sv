// vtm_qr_mrot: one CORDIC micro-rotation on CW-bit words, rotation with given direction bits or
//   (VEC) vectoring: the micro-stage of the QR engine's processors and of the rotation replay's.
// Function: shift i = SHIFT, r_k = rs(x_k, i), b_k = rs(x_k, 2i + 1), s_k = 1 - 2 d[k-1]:
//   2D (op_2d_i): x0' = x0 + s1 r1, x1' = x1 - s1 r0 (operands (x, y) in lanes 0, 1);
//   Householder 3D (op_h3_i), micro-rotation n = SHIFT (i = n + 1 of the specification):
//     x0' = x0 - b0 + s1 r1 + s2 r2, x1' = x1 - s1 r0 - s1 s2 b2, x2' = x2 - s2 r0 - s1 s2 b1;
//   4D (op_4d_i): x0' = x0 + s1 r1 + s2 r2 + s3 r3, x1' = x1 - s1 r0 - s3 r2 + s2 r3,
//     x2' = x2 - s2 r0 + s3 r1 - s1 r3, x3' = x3 - s3 r0 - s2 r1 + s1 r2;
//   none set, or a kind not built (HAS_*): lanes unchanged. At most one op_*_i is set. The
//   directions d are dir_i; with VEC and vec_i set, the signs of x1 .. x(LANES-1) (sgn(0) = +1),
//   given out on dir_o (rotation only, VEC = 0: no sign logic, dir_o = dir_i). IN_* name the
//   kinds that can arrive (IN_NONE: none set). LIVE = 0: a lane a kind does not rotate holds;
//   LIVE = 1: lane k is don't-care in a kind of k operands or fewer (lane 0 never). Each
//   term is then built ungated, gated, or as a select between two kinds' terms, only as far as
//   the kinds that arrive and see its lane need. Each output is x plus up to three terms: one
//   add, or one or two carry-save levels and one add (inferred, or the Brent-Kung vtm_qr_add
//   with ADD_BK); the rounding bits are carry-ins. No direction registers: the caller keeps them.
// Latency: combinational. Handshakes: none.
module vtm_qr_mrot
  import vtm_qr_pkg::*;
#(
    parameter int unsigned LANES   = 2,
    parameter int unsigned SHIFT   = 0,
    parameter int unsigned CW      = QR_C,
    parameter bit          HAS_2D  = 1'b1,
    parameter bit          HAS_H3  = 1'b0,
    parameter bit          HAS_4D  = 1'b0,
    parameter bit          IN_NONE = 1'b1,
    parameter bit          IN_2D   = 1'b1,
    parameter bit          IN_H3   = 1'b1,
    parameter bit          IN_4D   = 1'b1,
    parameter bit          LIVE    = 1'b0,
    parameter bit          VEC     = 1'b0,
    parameter bit          ADD_BK  = 1'b0
) (
    // Operation kind, at most one set
    input  logic                            op_2d_i,
    input  logic                            op_h3_i,
    input  logic                            op_4d_i,
    // Vectoring (VEC only): the directions are the signs of x1 .. x(LANES-1)
    input  logic                            vec_i,
    // Direction bits: dir_i[k] of operand k + 1 (2D: bit 0; Householder 3D: bits 1:0)
    input  logic        [      2:0]         dir_i,
    // Direction bits used (dir_i, or the vectoring's)
    output logic        [      2:0]         dir_o,
    // Operands and results
    input  logic signed [LANES-1:0][CW-1:0] x_i,
    output logic signed [LANES-1:0][CW-1:0] x_o
);

  localparam int unsigned ShiftB = 2 * SHIFT + 1;

  if ((LANES < 2) || (LANES > 4) || (HAS_H3 && (LANES < 3)) || (HAS_4D && (LANES < 4)) ||
      !(HAS_2D || HAS_H3 || HAS_4D) || (CW < 8)) begin : gen_param_check
    $error("vtm_qr_mrot: LANES must hold every kind built, one kind at least, CW >= 8");
  end

  // Kind sets, one bit per kind: bit 0 none, then 2D, Householder 3D, 4D (kind q has q + 1
  // operands).
  typedef logic [3:0] kinds_t;
  localparam int unsigned K2d = 1;
  localparam int unsigned KH3 = 2;
  localparam int unsigned K4d = 3;
  localparam kinds_t Built = {HAS_4D, HAS_H3, HAS_2D, 1'b0};
  localparam kinds_t Arrive = {IN_4D, IN_H3, IN_2D, IN_NONE};

  typedef logic signed [CW-1:0] word_t;
  typedef struct packed {
    word_t val;
    logic  cin;
  } term_t;
  typedef struct packed {
    word_t sum;
    word_t carry;
  } cs_t;

  // Kinds whose result lane k must be right: those that arrive and see the lane.
  function automatic kinds_t care(input int unsigned k);
    kinds_t c;
    for (int unsigned q = 0; q < 4; q++) begin
      c[q] = Arrive[q] && (!LIVE || (q >= k));
    end
    return c;
  endfunction

  // Kinds that put term A (use_a) or term B (use_b) in slot m of lane k, as in the formulas.
  function automatic kinds_t use_a(input int unsigned k, input int unsigned m);
    kinds_t u;
    u = '0;
    u[K4d] = 1'b1;
    u[KH3] = ((k == 0) && (m < 2)) || ((k == 1) && (m == 0)) || ((k == 2) && (m == 0));
    u[K2d] = (k < 2) && (m == 0);
    return u & Built;
  endfunction

  function automatic kinds_t use_b(input int unsigned k, input int unsigned m);
    kinds_t u;
    u      = '0;
    u[KH3] = ((k == 0) && (m == 2)) || ((k == 1) && (m == 1)) || ((k == 2) && (m == 1));
    return u & Built;
  endfunction

  // Slot m of lane k carries a term at all.
  function automatic bit slot_on(input int unsigned k, input int unsigned m);
    return |(care(k) & (use_a(k, m) | use_b(k, m)));
  endfunction

  function automatic int unsigned lane_terms(input int unsigned k);
    if (slot_on(k, 2)) return 3;
    if (slot_on(k, 1)) return 2;
    if (slot_on(k, 0)) return 1;
    return 0;
  endfunction

  // +-rs(v, i) as an addend and a carry-in (vtm_qr_pkg::qr_term on CW bits): shifts of the
  // whole word or more give the sign fill and the sign as rounding bit.
  function automatic term_t term(input word_t v, input int unsigned i, input logic neg);
    term_t r;
    logic  rbit;
    word_t sh;
    if (i == 0) begin
      rbit = 1'b0;
    end else if (i > CW) begin
      rbit = unsigned'(v[CW-1]);
    end else begin
      rbit = unsigned'(v[i-1]);
    end
    if (i >= CW) begin
      sh = v >>> (CW - 1);
    end else begin
      sh = v >>> i;
    end
    r.val = neg ? ~sh : sh;
    r.cin = rbit ^ neg;
    return r;
  endfunction

  function automatic term_t gate(input term_t v, input logic en);
    term_t g;
    g = '0;
    if (en) begin
      g = v;
    end
    return g;
  endfunction

  // Carry-save step: a + b + c = sum + carry; cin fills the free bit 0 of the carry.
  function automatic cs_t csa(input word_t a, input word_t b, input word_t c, input logic cin);
    cs_t r;
    r.sum   = a ^ b ^ c;
    r.carry = (((a & b) | (a & c) | (b & c)) << 1) | word_t'(cin);
    return r;
  endfunction

  kinds_t            ops;
  logic   [2:0]      d;
  logic              d12;
  word_t  [3:0]      x;
  term_t  [3:0][2:0] ta;
  term_t  [3:0][2:0] tb;
  term_t  [3:0][2:0] t;

  assign ops = {op_4d_i, op_h3_i, op_2d_i, 1'b0};

  // Operands widened to four lanes; the missing ones are never used.
  always_comb begin
    x = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      x[k] = signed'(x_i[k]);
    end
  end

  // Directions: given, or in vectoring the signs of the operands this micro-rotation turns.
  for (genvar b = 0; b < 3; b++) begin : gen_dir
    if (VEC && (int'(LANES) > b + 1)) begin : gen_vec
      assign d[b] = vec_i ? unsigned'(x[b+1][CW-1]) : dir_i[b];
    end else begin : gen_rot
      assign d[b] = dir_i[b];
    end
  end
  assign dir_o = d;
  assign d12   = d[0] ^ d[1];

  // ta[k][m], tb[k][m]: the two terms slot m of lane k can take (use_a, use_b).
  always_comb begin
    ta       = '0;
    tb       = '0;
    ta[0][0] = term(x[1], SHIFT, d[0]);
    ta[0][1] = term(x[2], SHIFT, d[1]);
    ta[0][2] = term(x[3], SHIFT, d[2]);
    tb[0][2] = term(x[0], ShiftB, 1'b1);
    ta[1][0] = term(x[0], SHIFT, ~d[0]);
    ta[1][1] = term(x[2], SHIFT, ~d[2]);
    tb[1][1] = term(x[2], ShiftB, ~d12);
    ta[1][2] = term(x[3], SHIFT, d[1]);
    ta[2][0] = term(x[0], SHIFT, ~d[1]);
    ta[2][1] = term(x[1], SHIFT, d[2]);
    tb[2][1] = term(x[1], ShiftB, ~d12);
    ta[2][2] = term(x[3], SHIFT, ~d[0]);
    ta[3][0] = term(x[0], SHIFT, ~d[2]);
    ta[3][1] = term(x[1], SHIFT, ~d[1]);
    ta[3][2] = term(x[2], SHIFT, d[0]);
  end

  // Each slot as its kinds need it: a kind that must see zero there gates the term by the
  // enables of the kinds that use it; two terms that every such kind uses are selected.
  for (genvar k = 0; k < 4; k++) begin : gen_lane_t
    for (genvar m = 0; m < 3; m++) begin : gen_slot
      localparam kinds_t Ua = use_a(k, m);
      localparam kinds_t Ub = use_b(k, m);
      localparam kinds_t C = care(k);
      localparam bit NeedA = |(C & Ua);
      localparam bit NeedB = |(C & Ub);
      localparam bit NeedZ = |(C & ~(Ua | Ub));
      if (!NeedA && !NeedB) begin : gen_zero
        assign t[k][m] = '0;
      end else if (!NeedB && !NeedZ) begin : gen_a
        assign t[k][m] = ta[k][m];
      end else if (!NeedB) begin : gen_a_gated
        assign t[k][m] = gate(ta[k][m], |(ops & Ua));
      end else if (!NeedA && !NeedZ) begin : gen_b
        assign t[k][m] = tb[k][m];
      end else if (!NeedA) begin : gen_b_gated
        assign t[k][m] = gate(tb[k][m], |(ops & Ub));
      end else if (!NeedZ) begin : gen_sel
        assign t[k][m] = |(ops & Ub) ? tb[k][m] : ta[k][m];
      end else begin : gen_or
        assign t[k][m] = gate(ta[k][m], |(ops & Ua)) | gate(tb[k][m], |(ops & Ub));
      end
    end
  end

  // One adder per lane, as wide as its terms need.
  for (genvar k = 0; k < LANES; k++) begin : gen_lane
    localparam int unsigned Terms = lane_terms(k);
    if (Terms == 0) begin : gen_none
      assign x_o[k] = unsigned'(x[k]);
    end else begin : gen_sum
      word_t a;
      word_t b;
      logic  cin;
      if (Terms == 1) begin : gen_t1
        assign a   = x[k];
        assign b   = t[k][0].val;
        assign cin = t[k][0].cin;
      end else if (Terms == 2) begin : gen_t2
        cs_t l1;
        assign l1  = csa(x[k], t[k][0].val, t[k][1].val, t[k][0].cin);
        assign a   = l1.sum;
        assign b   = l1.carry;
        assign cin = t[k][1].cin;
      end else begin : gen_t3
        cs_t l1;
        cs_t l2;
        assign l1  = csa(x[k], t[k][0].val, t[k][1].val, t[k][0].cin);
        assign l2  = csa(l1.sum, l1.carry, t[k][2].val, t[k][1].cin);
        assign a   = l2.sum;
        assign b   = l2.carry;
        assign cin = t[k][2].cin;
      end
      if (ADD_BK) begin : gen_bk
        logic [CW-1:0] s;
        logic          unused_co;
        vtm_qr_add #(
            .W(CW)
        ) u_add (
            .a_i  (unsigned'(a)),
            .b_i  (unsigned'(b)),
            .cin_i(cin),
            .s_o  (s),
            .co_o (unused_co)
        );
        assign x_o[k] = s;
      end else begin : gen_inf
        // {a, 1} + {b, cin}: the carry-in enters through the low bit.
        logic [CW:0] s;
        assign s      = {a, 1'b1} + {b, cin};
        assign x_o[k] = s[CW:1];
        logic unused_s;
        assign unused_s = s[0];
      end
    end
  end

  // Kinds, directions and lanes a configuration does not read.
  logic unused_mrot;
  assign unused_mrot = ^{vec_i, ops, x, ta, tb, t};

endmodule
