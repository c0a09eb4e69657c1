// vtm_qr_ms2d: one register stage of a 2D CORDIC processor, two chained micro-rotations.
// Function: micro-rotations n = SHIFT and SHIFT + 1 (shift i = n) of the 2D CORDIC of the
//   specification, x' = x + s * rs(y, i), y' = y - s * rs(x, i). A vectoring takes s from the sign
//   of y before each micro-rotation (sgn(0) = +1) and stores both direction bits in the stage's
//   direction register of its (slot, set) (SLOTS x SETS registers; with one slot or one set the
//   operation's index is ignored); a rotation of the same set uses the stored bits
//   (implicit angle transfer). The in-order pipeline makes every rotation of a pass reach this
//   stage after its vectoring has left it. The direction bits also travel with a vectoring to
//   the register bank for the direction record. The arithmetic is vtm_qr_mrot's, as in the
//   rotation replay.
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
  vtm_qr_c_t [               1:0]                v0;
  vtm_qr_c_t [               1:0]                v1;
  vtm_qr_c_t [               1:0]                v2;
  logic      [CORDIC_2D_ITER-1:0]                dir_next;

  assign dslot = (SLOTS > 1) ? in_op_i.slot[DirSlotW-1:0] : '0;
  assign dset = (SETS > 1) ? in_op_i.set[DirSetW-1:0] : '0;
  assign dir_stored = dir_q[dslot][dset];

  // Two micro-rotations (vtm_qr_mrot, lane 0 x, lane 1 y); in vectoring each direction is the
  // sign of the y it turns, the second one that of the first's result.
  assign v0[0] = in_x_i;
  assign v0[1] = in_y_i;
  assign d0    = in_op_i.vec ? unsigned'(in_y_i[QR_C-1]) : dir_stored[0];

  vtm_qr_mrot #(
      .LANES(2),
      .SHIFT(SHIFT)
  ) u_mr0 (
      .op_2d_i(1'b1),
      .op_h3_i(1'b0),
      .op_4d_i(1'b0),
      .dir_i  ({2'b00, d0}),
      .x_i    (v0),
      .x_o    (v1)
  );

  assign d1 = in_op_i.vec ? unsigned'(v1[1][QR_C-1]) : dir_stored[1];

  vtm_qr_mrot #(
      .LANES(2),
      .SHIFT(SHIFT + 1)
  ) u_mr1 (
      .op_2d_i(1'b1),
      .op_h3_i(1'b0),
      .op_4d_i(1'b0),
      .dir_i  ({2'b00, d1}),
      .x_i    (v1),
      .x_o    (v2)
  );

  always_comb begin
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
      out_x_o   <= v2[0];
      out_y_o   <= v2[1];
      out_dir_o <= dir_next;
    end
  end

endmodule
