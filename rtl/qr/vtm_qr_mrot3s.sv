// vtm_qr_mrot3s: one Householder 3D CORDIC micro-rotation with given direction bits and one of
//   two shifts, for a processor that runs its micro-rotations through the same stages twice.
// Function: micro-rotation n (i = n + 1 of the specification), n = SHIFT_A, or SHIFT_B when
//   sel_b_i is set; r_k = rs(x_k, n), b_k = rs(x_k, 2n + 1), s_k = 1 - 2 dir_i[k-1]:
//   x0' = x0 - b0 + s1 r1 + s2 r2, x1' = x1 - s1 r0 - s1 s2 b2, x2' = x2 - s2 r0 - s1 s2 b1, the
//   same terms and sums as vtm_qr_mrot's Householder 3D form; each term's shifted word and
//   rounding bit are selected between the two shifts before its sign, so one set of adders
//   serves both. With HAS_B = 0 the micro-rotation exists for SHIFT_A only and a pass with
//   sel_b_i set leaves the lanes unchanged. Each output is x plus two or three terms: one or two
//   carry-save levels and one add; the rounding bits are carry-ins.
// Latency: combinational. Handshakes: none.
module vtm_qr_mrot3s
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SHIFT_A = 0,
    parameter int unsigned SHIFT_B = 0,
    parameter bit          HAS_B   = 1'b1
) (
    // Shift select: 0 SHIFT_A, 1 SHIFT_B
    input  logic            sel_b_i,
    // Direction bits: dir_i[k] of operand k + 1
    input  logic      [1:0] dir_i,
    // Operands and results
    input  vtm_qr_c_t [2:0] x_i,
    output vtm_qr_c_t [2:0] x_o
);

  localparam int unsigned ShiftBa = 2 * SHIFT_A + 1;
  localparam int unsigned ShiftBb = 2 * SHIFT_B + 1;

  // A term of word v at shift ia or ib (sel), negated when neg: the shifted word and its
  // rounding bit are chosen first.
  function automatic vtm_qr_term_t term2(input vtm_qr_c_t v, input int unsigned ia,
                                         input int unsigned ib, input logic sel, input logic neg);
    vtm_qr_term_t m;
    vtm_qr_term_t r;
    m = (sel && HAS_B) ? qr_term(v, ib, 1'b0) : qr_term(v, ia, 1'b0);
    r.val = neg ? ~m.val : m.val;
    r.cin = m.cin ^ neg;
    return r;
  endfunction

  logic                    d12;
  vtm_qr_term_t [2:0][1:0] t;
  vtm_qr_term_t            t02;
  vtm_qr_c_t    [2:0]      x_rot;

  assign d12 = dir_i[0] ^ dir_i[1];

  always_comb begin
    t[0][0] = term2(x_i[1], SHIFT_A, SHIFT_B, sel_b_i, dir_i[0]);
    t[0][1] = term2(x_i[2], SHIFT_A, SHIFT_B, sel_b_i, dir_i[1]);
    t02     = term2(x_i[0], ShiftBa, ShiftBb, sel_b_i, 1'b1);
    t[1][0] = term2(x_i[0], SHIFT_A, SHIFT_B, sel_b_i, ~dir_i[0]);
    t[1][1] = term2(x_i[2], ShiftBa, ShiftBb, sel_b_i, ~d12);
    t[2][0] = term2(x_i[0], SHIFT_A, SHIFT_B, sel_b_i, ~dir_i[1]);
    t[2][1] = term2(x_i[1], ShiftBa, ShiftBb, sel_b_i, ~d12);
  end

  assign x_rot[0] = qr_sum4(x_i[0], t[0][0], t[0][1], t02);
  assign x_rot[1] = qr_sum3(x_i[1], t[1][0], t[1][1]);
  assign x_rot[2] = qr_sum3(x_i[2], t[2][0], t[2][1]);

  // Without a second micro-rotation the lanes pass unchanged when it is selected.
  assign x_o = (sel_b_i && !HAS_B) ? x_i : x_rot;

endmodule
