// vtm_rep_mrot: one CORDIC micro-rotation with given direction bits, for the rotation replay's
//   processors: the arithmetic of vtm_qr_mrot (rtl/qr, same terms, rounding and sums) on CW-bit
//   words, with only the gates the replay's lanes need.
// Function: shift i = SHIFT, r_k = rs(x_k, i), b_k = rs(x_k, 2i + 1), s_k = 1 - 2 dir_i[k-1]:
//   2D (op_2d_i): x0' = x0 + s1 r1, x1' = x1 - s1 r0;
//   Householder 3D (op_h3_i): x0' = x0 - b0 + s1 r1 + s2 r2, x1' = x1 - s1 r0 - s1 s2 b2,
//     x2' = x2 - s2 r0 - s1 s2 b1;
//   4D (op_4d_i): x0' = x0 + s1 r1 + s2 r2 + s3 r3, x1' = x1 - s1 r0 - s3 r2 + s2 r3,
//     x2' = x2 - s2 r0 + s3 r1 - s1 r3, x3' = x3 - s3 r0 - s2 r1 + s1 r2.
//   Two lanes (2D processor): with GATE_2D, op_2d_i low leaves both lanes unchanged; without
//   it both lanes always rotate (for a processor whose idle rows are never used). Four lanes
//   (Re-pass processor, HAS_4D): a lane is live in the kinds that use it (lane 0 always, lane 1
//   from 2D, lane 2 from Householder 3D, lane 3 in 4D only) and holds unchanged in a live kind
//   the stage does not run; a term is gated only where a live kind must not see it, so the
//   words of lanes that are not live are don't-care (no live lane reads them: every term of a
//   lane above a kind's lanes is gated off for that kind). Each lane's result is one
//   carry-propagate add (vtm_rep_add) after up to two carry-save levels; the rounding bits are
//   carry-ins.
// Latency: combinational. Handshakes: none.
module vtm_rep_mrot #(
    parameter int unsigned LANES   = 2,
    parameter int unsigned SHIFT   = 0,
    parameter int unsigned CW      = 24,
    parameter bit          HAS_2D  = 1'b1,
    parameter bit          HAS_H3  = 1'b0,
    parameter bit          HAS_4D  = 1'b0,
    parameter bit          GATE_2D = 1'b1
) (
    // Operation kind, at most one set
    input  logic                            op_2d_i,
    input  logic                            op_h3_i,
    input  logic                            op_4d_i,
    // Direction bits: dir_i[k] of operand k + 1
    input  logic        [      2:0]         dir_i,
    // Operands and results
    input  logic signed [LANES-1:0][CW-1:0] x_i,
    output logic signed [LANES-1:0][CW-1:0] x_o
);

  localparam int unsigned ShiftB = 2 * SHIFT + 1;

  if (!(((LANES == 2) && HAS_2D && !HAS_H3 && !HAS_4D) || ((LANES == 4) && HAS_4D)) ||
      (CW < 8)) begin : gen_param_check
    $error("vtm_rep_mrot: two lanes of 2D, or four lanes with 4D (and 2D, H3), CW >= 8");
  end

  typedef logic signed [CW-1:0] word_t;
  typedef struct packed {
    word_t val;
    logic  cin;
  } term_t;

  // +-rs(v, i) as an addend and a carry-in (vtm_qr_pkg::qr_term on CW bits).
  function automatic term_t term(input word_t v, input int unsigned i, input logic neg);
    term_t t;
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
    t.val = neg ? ~sh : sh;
    t.cin = rbit ^ neg;
    return t;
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
  typedef struct packed {
    word_t sum;
    word_t carry;
  } cs_t;

  function automatic cs_t csa(input word_t a, input word_t b, input word_t c, input logic cin);
    cs_t r;
    r.sum   = a ^ b ^ c;
    r.carry = (((a & b) | (a & c) | (b & c)) << 1) | word_t'(cin);
    return r;
  endfunction

  // Operands and results as signed words.
  word_t [LANES-1:0] xs;
  word_t [LANES-1:0] ys;

  for (genvar k = 0; k < LANES; k++) begin : gen_io
    assign xs[k] = signed'(x_i[k]);
  end
  assign x_o = ys;

  if (LANES == 2) begin : gen_2d
    logic                en;
    term_t [1:0]         t;
    logic  [1:0]         unused_co;
    logic  [1:0][CW-1:0] sum_u;

    assign en   = GATE_2D ? op_2d_i : 1'b1;
    assign t[0] = gate(term(xs[1], SHIFT, dir_i[0]), en);
    assign t[1] = gate(term(xs[0], SHIFT, ~dir_i[0]), en);

    // One adder per lane: x + term, the term's rounding bit as carry-in.
    for (genvar k = 0; k < 2; k++) begin : gen_lane
      vtm_rep_add #(
          .W(CW)
      ) u_add (
          .a_i  (unsigned'(xs[k])),
          .b_i  (unsigned'(t[k].val)),
          .cin_i(t[k].cin),
          .s_o  (sum_u[k]),
          .co_o (unused_co[k])
      );
      assign ys[k] = signed'(sum_u[k]);
    end

    logic unused_2d;
    assign unused_2d = ^{op_h3_i, op_4d_i, dir_i[2:1], unused_co};
  end else begin : gen_4l
    logic             d12;
    logic             en_2d;
    logic             en_h3;
    logic             en_4d;
    logic             en_any;
    logic             en_hd;
    term_t [3:0][2:0] t;

    assign d12    = dir_i[0] ^ dir_i[1];
    assign en_2d  = HAS_2D & op_2d_i;
    assign en_h3  = HAS_H3 & op_h3_i;
    assign en_4d  = op_4d_i;
    assign en_any = en_2d | en_h3 | en_4d;
    assign en_hd  = en_h3 | en_4d;

    always_comb begin
      t = '0;
      // Lane 0: live in every kind (and in none).
      t[0][0] = gate(term(xs[1], SHIFT, dir_i[0]), en_any);
      t[0][1] = gate(term(xs[2], SHIFT, dir_i[1]), en_hd);
      t[0][2] = gate(term(xs[3], SHIFT, dir_i[2]), en_4d);
      if (HAS_H3) begin
        t[0][2] = t[0][2] | gate(term(xs[0], ShiftB, 1'b1), en_h3);
      end
      // Lane 1: live in 2D, Householder 3D and 4D; its shared term needs a gate only where the
      // stage lacks one of them.
      t[1][0] = gate(term(xs[0], SHIFT, ~dir_i[0]), (HAS_2D && HAS_H3) ? 1'b1 : en_any);
      t[1][1] = gate(term(xs[2], SHIFT, ~dir_i[2]), en_4d);
      if (HAS_H3) begin
        t[1][1] = t[1][1] | gate(term(xs[2], ShiftB, ~d12), en_h3);
      end
      t[1][2] = gate(term(xs[3], SHIFT, dir_i[1]), en_4d);
      // Lane 2: live in Householder 3D and 4D.
      if (HAS_H3) begin
        t[2][0] = term(xs[0], SHIFT, ~dir_i[1]);
        t[2][1] = en_h3 ? term(xs[1], ShiftB, ~d12) : term(xs[1], SHIFT, dir_i[2]);
      end else begin
        t[2][0] = gate(term(xs[0], SHIFT, ~dir_i[1]), en_4d);
        t[2][1] = gate(term(xs[1], SHIFT, dir_i[2]), en_4d);
      end
      t[2][2] = gate(term(xs[3], SHIFT, ~dir_i[0]), en_4d);
      // Lane 3: live in 4D only, so never gated.
      t[3][0] = term(xs[0], SHIFT, ~dir_i[2]);
      t[3][1] = term(xs[1], SHIFT, ~dir_i[1]);
      t[3][2] = term(xs[2], SHIFT, dir_i[0]);
    end

    // x + t1 + t2 + t3 per lane: two carry-save levels and one adder; the terms' rounding bits
    // fill the free bit 0 of each carry vector and the adder's carry-in.
    for (genvar k = 0; k < 4; k++) begin : gen_lane
      cs_t           l1;
      cs_t           l2;
      logic          unused_co;
      logic [CW-1:0] sum_u;

      assign l1 = csa(xs[k], t[k][0].val, t[k][1].val, t[k][0].cin);
      assign l2 = csa(l1.sum, l1.carry, t[k][2].val, t[k][1].cin);

      vtm_rep_add #(
          .W(CW)
      ) u_add (
          .a_i  (unsigned'(l2.sum)),
          .b_i  (unsigned'(l2.carry)),
          .cin_i(t[k][2].cin),
          .s_o  (sum_u),
          .co_o (unused_co)
      );
      assign ys[k] = signed'(sum_u);
    end
  end

endmodule
