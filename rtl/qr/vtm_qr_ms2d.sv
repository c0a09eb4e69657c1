// vtm_qr_ms2d: one register stage of a 2D CORDIC processor, two chained micro-rotations.
// Function: micro-rotations n = SHIFT and SHIFT + 1 (shift i = n) of the 2D CORDIC of the
//   specification, x' = x + s * rs(y, i), y' = y - s * rs(x, i). A vectoring takes s from the sign
//   of y before each micro-rotation (sgn(0) = +1) and stores both direction bits in the stage's
//   direction register of its (slot, set) (SLOTS x SETS registers; with one slot or one set the
//   operation's index is ignored); a rotation of the same set uses the stored bits
//   (implicit angle transfer). The in-order pipeline makes every rotation of a pass reach this
//   stage after its vectoring has left it. The direction bits also travel with a vectoring to
//   the register bank for the direction record.
// Latency: 1 cycle. Handshakes: none (the pipeline never stalls).
module vtm_qr_ms2d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned SETS  = QR_SETS,
    parameter int unsigned SHIFT = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Operation in
    input  logic                            in_valid_i,
    input  vtm_qr_op_t                      in_op_i,
    input  vtm_qr_c_t                       in_x_i,
    input  vtm_qr_c_t                       in_y_i,
    input  logic       [CORDIC_2D_ITER-1:0] in_dir_i,
    // Operation out, registered
    output logic                            out_valid_o,
    output vtm_qr_op_t                      out_op_o,
    output vtm_qr_c_t                       out_x_o,
    output vtm_qr_c_t                       out_y_o,
    output logic       [CORDIC_2D_ITER-1:0] out_dir_o
);

  localparam int unsigned DirSlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned DirSetW = (SETS > 1) ? $clog2(SETS) : 1;

  if ((SHIFT + 1 >= CORDIC_2D_ITER) || (SLOTS > QR_SLOT_MAX) || (SETS > QR_SETS))
  begin : gen_param_check
    $error("vtm_qr_ms2d: SHIFT + 1 must be below CORDIC_2D_ITER, SLOTS and SETS in range");
  end

  logic      [         SLOTS-1:0][SETS-1:0][1:0] dir_q;
  logic      [      DirSlotW-1:0]                dslot;
  logic      [       DirSetW-1:0]                dset;
  logic      [               1:0]                dir_stored;
  logic                                          d0;
  logic                                          d1;
  vtm_qr_c_t                                     x1;
  vtm_qr_c_t                                     y1;
  vtm_qr_c_t                                     x2;
  vtm_qr_c_t                                     y2;
  logic      [CORDIC_2D_ITER-1:0]                dir_next;

  assign dslot = (SLOTS > 1) ? in_op_i.slot[DirSlotW-1:0] : '0;
  assign dset = (SETS > 1) ? in_op_i.set[DirSetW-1:0] : '0;
  assign dir_stored = dir_q[dslot][dset];

  // Two micro-rotations; in vectoring the second direction is the sign of the first's y.
  always_comb begin
    d0 = in_op_i.vec ? unsigned'(in_y_i[QR_C-1]) : dir_stored[0];
    x1 = qr_add(in_x_i, qr_term(in_y_i, SHIFT, d0).val, qr_term(in_y_i, SHIFT, d0).cin);
    y1 = qr_add(in_y_i, qr_term(in_x_i, SHIFT, ~d0).val, qr_term(in_x_i, SHIFT, ~d0).cin);
    d1 = in_op_i.vec ? unsigned'(y1[QR_C-1]) : dir_stored[1];
    x2 = qr_add(x1, qr_term(y1, SHIFT + 1, d1).val, qr_term(y1, SHIFT + 1, d1).cin);
    y2 = qr_add(y1, qr_term(x1, SHIFT + 1, ~d1).val, qr_term(x1, SHIFT + 1, ~d1).cin);
    dir_next = in_dir_i;
    dir_next[SHIFT] = d0;
    dir_next[SHIFT+1] = d1;
  end

  // Direction registers: written by a vectoring, read by the rotations of its set.
  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_op_i.vec) begin
      dir_q[dslot][dset] <= {d1, d0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      out_op_o  <= in_op_i;
      out_x_o   <= x2;
      out_y_o   <= y2;
      out_dir_o <= dir_next;
    end
  end

endmodule
