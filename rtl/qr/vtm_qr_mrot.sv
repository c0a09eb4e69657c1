// vtm_qr_mrot: one CORDIC micro-rotation with given direction bits (rotation form): the
//   arithmetic of every micro-rotation stage of the QR engine's processors and of the replay's.
// Function: shift i = SHIFT, r_k = rs(x_k, i), b_k = rs(x_k, 2i + 1), s_k = 1 - 2 dir_i[k-1]:
//   2D (op_2d_i): x0' = x0 + s1 r1, x1' = x1 - s1 r0 (operands (x, y) in lanes 0, 1);
//   Householder 3D (op_h3_i), micro-rotation n = SHIFT (i = n + 1 of the specification):
//     x0' = x0 - b0 + s1 r1 + s2 r2, x1' = x1 - s1 r0 - s1 s2 b2, x2' = x2 - s2 r0 - s1 s2 b1;
//   4D (op_4d_i): x0' = x0 + s1 r1 + s2 r2 + s3 r3, x1' = x1 - s1 r0 - s3 r2 + s2 r3,
//     x2' = x2 - s2 r0 + s3 r1 - s1 r3, x3' = x3 - s3 r0 - s2 r1 + s1 r2;
//   none set: lanes unchanged. At most one op_*_i is set; kinds a stage cannot run (HAS_*) are
//   not built. The kinds share the terms of shift i, so a stage that runs several selects only
//   the terms in which they differ. With HOLD_IDLE a lane the operation does not rotate is
//   unchanged; without it (only without Householder 3D) lanes 2, 3 keep their 4D terms on and
//   are don't-care unless the operation is 4D (for callers that discard them). Each output is x
//   plus up to three terms: one add, or one or two carry-save levels and one add; the rounding
//   bits are carry-ins. No vectoring, no direction registers: the caller supplies the bits.
// Latency: combinational. Handshakes: none.
module vtm_qr_mrot
  import vtm_qr_pkg::*;
#(
    parameter int unsigned LANES     = 2,
    parameter int unsigned SHIFT     = 0,
    parameter bit          HAS_2D    = 1'b1,
    parameter bit          HAS_H3    = 1'b0,
    parameter bit          HAS_4D    = 1'b0,
    parameter bit          HOLD_IDLE = 1'b1
) (
    // Operation kind, at most one set
    input  logic                  op_2d_i,
    input  logic                  op_h3_i,
    input  logic                  op_4d_i,
    // Direction bits: dir_i[k] of operand k + 1 (2D: bit 0; Householder 3D: bits 1:0)
    input  logic      [      2:0] dir_i,
    // Operands and results
    input  vtm_qr_c_t [LANES-1:0] x_i,
    output vtm_qr_c_t [LANES-1:0] x_o
);

  localparam int unsigned ShiftB = 2 * SHIFT + 1;

  if ((LANES < 2) || (LANES > 4) || (HAS_H3 && (LANES < 3)) || (HAS_4D && (LANES < 4)) ||
      !(HAS_2D || HAS_H3 || HAS_4D) || (!HOLD_IDLE && HAS_H3)) begin : gen_param_check
    $error("vtm_qr_mrot: LANES must hold every kind built; HOLD_IDLE = 0 only without H3");
  end

  // Terms in use per lane, for the adder of that lane.
  function automatic int unsigned lane_terms(input int unsigned k);
    int unsigned n;
    n = 0;
    if (HAS_2D && (k < 2)) n = 1;
    if (HAS_H3 && (k < 3)) n = (k == 0) ? 3 : 2;
    if (HAS_4D) n = 3;
    return n;
  endfunction

  function automatic vtm_qr_term_t gate(input vtm_qr_term_t v, input logic en);
    vtm_qr_term_t g;
    g = '0;
    if (en) begin
      g = v;
    end
    return g;
  endfunction

  logic                    d12;
  logic                    en_2d;
  logic                    en_h3;
  logic                    en_4d;
  logic                    en_any;
  logic                    en_hd;
  logic                    en_l2;
  logic                    en_l4;
  vtm_qr_c_t    [3:0]      x;
  vtm_qr_term_t [3:0][2:0] t;

  // Operands widened to four lanes; the missing ones are never used.
  always_comb begin
    x = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      x[k] = x_i[k];
    end
  end

  assign d12    = dir_i[0] ^ dir_i[1];
  assign en_2d  = HAS_2D & op_2d_i;
  assign en_h3  = HAS_H3 & op_h3_i;
  assign en_4d  = HAS_4D & op_4d_i;
  // Shift-i terms of x0 and x1 in lanes 0, 1: every kind; of x2 in lane 0 and of x0 in lane 2:
  // Householder 3D and 4D. The other 4D terms of lanes 2, 3 (which 2D does not rotate) stay on
  // without HOLD_IDLE.
  assign en_any = en_2d | en_h3 | en_4d;
  assign en_hd  = en_h3 | en_4d;
  assign en_l2  = HOLD_IDLE ? en_hd : 1'b1;
  assign en_l4  = HOLD_IDLE ? en_4d : 1'b1;

  // t[k][m]: term m of lane k. A term two kinds share is built once, with the OR of their
  // enables; where two kinds put different terms in one slot, both are gated exactly and ORed.
  always_comb begin
    t = '0;
    // Lane 0.
    t[0][0] = gate(qr_term(x[1], SHIFT, dir_i[0]), en_any);
    if (HAS_H3 || HAS_4D) begin
      t[0][1] = gate(qr_term(x[2], SHIFT, dir_i[1]), en_hd);
    end
    if (HAS_4D) begin
      t[0][2] = gate(qr_term(x[3], SHIFT, dir_i[2]), en_4d);
    end
    if (HAS_H3) begin
      t[0][2] = t[0][2] | gate(qr_term(x[0], ShiftB, 1'b1), en_h3);
    end
    // Lane 1.
    t[1][0] = gate(qr_term(x[0], SHIFT, ~dir_i[0]), en_any);
    if (HAS_4D) begin
      t[1][1] = gate(qr_term(x[2], SHIFT, ~dir_i[2]), en_4d);
      t[1][2] = gate(qr_term(x[3], SHIFT, dir_i[1]), en_4d);
    end
    if (HAS_H3) begin
      t[1][1] = t[1][1] | gate(qr_term(x[2], ShiftB, ~d12), en_h3);
    end
    // Lane 2.
    if (HAS_H3 || HAS_4D) begin
      t[2][0] = gate(qr_term(x[0], SHIFT, ~dir_i[1]), en_l2);
    end
    if (HAS_4D) begin
      t[2][1] = gate(qr_term(x[1], SHIFT, dir_i[2]), en_l4);
      t[2][2] = gate(qr_term(x[3], SHIFT, ~dir_i[0]), en_l4);
    end
    if (HAS_H3) begin
      t[2][1] = t[2][1] | gate(qr_term(x[1], ShiftB, ~d12), en_h3);
    end
    // Lane 3 (4D only).
    if (HAS_4D) begin
      t[3][0] = gate(qr_term(x[0], SHIFT, ~dir_i[2]), en_l4);
      t[3][1] = gate(qr_term(x[1], SHIFT, ~dir_i[1]), en_l4);
      t[3][2] = gate(qr_term(x[2], SHIFT, dir_i[0]), en_l4);
    end
  end

  // One adder per lane, as wide as its terms need.
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      case (lane_terms(
          k
      ))
        0: x_o[k] = x[k];
        1: x_o[k] = qr_add(x[k], t[k][0].val, t[k][0].cin);
        2: x_o[k] = qr_sum3(x[k], t[k][0], t[k][1]);
        default: x_o[k] = qr_sum4(x[k], t[k][0], t[k][1], t[k][2]);
      endcase
    end
  end

endmodule
