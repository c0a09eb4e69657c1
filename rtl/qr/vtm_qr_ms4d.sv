// vtm_qr_ms4d: one register stage of the 4D/2D configurable CORDIC processor, one
//   micro-rotation.
// Function: micro-rotation N of the 4D CORDIC of the specification (shift QR_4D_SHIFT[N]):
//   x1' = x1 + s1 r2 + s2 r3 + s3 r4, x2' = x2 - s1 r1 - s3 r3 + s2 r4,
//   x3' = x3 - s2 r1 + s3 r2 - s1 r4, x4' = x4 - s3 r1 - s2 r2 + s1 r3, r_k = rs(x_k, i), each
//   output one four-operand sum (vtm_qr_mrot: two carry-save levels, one carry-propagate add).
//   In 2D mode (IM operations) the stage performs 2D micro-rotation QR_4D_AS_2D[N] on (x1, x2)
//   with the terms of x3 and x4 forced to zero, or passes (x1, x2) through where that index is
//   -1; x3 and x4 of an IM operation are don't-care (the processor uses lanes 1 and 2 only).
//   Directions: a vectoring takes s_k from the signs of x2, x3, x4 (2D: of x2) and stores them
//   in the stage's direction register of its slot and pass kind: three bits per slot for the
//   RE pass, one bit per (slot, row) for the IM passes (none in a stage that 2D mode passes
//   through); rotations use the stored bits.
// Latency: 1 cycle. Handshakes: none.
module vtm_qr_ms4d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 3,
    parameter int unsigned N     = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Operation in
    input  logic                 in_valid_i,
    input  vtm_qr_op_t           in_op_i,
    input  vtm_qr_c_t      [3:0] in_x_i,
    input  vtm_qr_re_dir_t       in_dir_i,
    // Operation out, registered
    output logic                 out_valid_o,
    output vtm_qr_op_t           out_op_o,
    output vtm_qr_c_t      [3:0] out_x_o,
    output vtm_qr_re_dir_t       out_dir_o
);

  localparam int unsigned Shift = QR_4D_SHIFT[N];
  localparam int Index2d = QR_4D_AS_2D[N];
  localparam int unsigned Index2dSafe = (Index2d >= 0) ? Index2d : 0;

  if (N >= CORDIC_4D_ITER) begin : gen_n_check
    $error("vtm_qr_ms4d: N must be below CORDIC_4D_ITER");
  end

  logic           [SLOTS-1:0][2:0] dir_re_q;
  logic           [      2:0]      d_stored;
  logic           [      2:0]      d;
  logic                            mode_2d;
  vtm_qr_c_t      [      3:0]      x_next;
  vtm_qr_re_dir_t                  dir_next;

  assign mode_2d = (in_op_i.kind == QR_OP_IM);

  always_comb begin
    if (in_op_i.vec) begin
      d = mode_2d ? {2'b00, in_x_i[1][QR_C-1]}
                  : {in_x_i[3][QR_C-1], in_x_i[2][QR_C-1], in_x_i[1][QR_C-1]};
    end else begin
      d = d_stored;
    end
  end

  // Direction registers: written by a vectoring, read by the rotations of its set.
  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_op_i.vec && !mode_2d) begin
      dir_re_q[in_op_i.slot] <= d;
    end
  end

  if (Index2d >= 0) begin : gen_dir_im
    logic [SLOTS-1:0][QR_SETS-1:0] dir_im_q;
    always_ff @(posedge clk_i) begin
      if (in_valid_i && in_op_i.vec && mode_2d) begin
        dir_im_q[in_op_i.slot][in_op_i.set] <= d[0];
      end
    end
    assign d_stored = mode_2d ? {2'b00, dir_im_q[in_op_i.slot][in_op_i.set]}
                              : dir_re_q[in_op_i.slot];
  end else begin : gen_dir_pass
    // 2D mode passes this stage's operands through: its IM directions are never used.
    assign d_stored = mode_2d ? 3'b000 : dir_re_q[in_op_i.slot];
  end

  // The micro-rotation (vtm_qr_mrot): 4D for an RE operation; for an IM operation the 2D one on
  // lanes 0, 1, or none where 2D mode passes this stage. Lanes 2, 3 of an IM operation are not
  // used (the processor's output takes lanes 0, 1), so their 4D terms stay on (HOLD_IDLE = 0).
  vtm_qr_mrot #(
      .LANES    (4),
      .SHIFT    (Shift),
      .HAS_2D   (Index2d >= 0),
      .HAS_H3   (1'b0),
      .HAS_4D   (1'b1),
      .HOLD_IDLE(1'b0)
  ) u_mr (
      .op_2d_i(mode_2d),
      .op_h3_i(1'b0),
      .op_4d_i(!mode_2d),
      .dir_i  (d),
      .x_i    (in_x_i),
      .x_o    (x_next)
  );

  always_comb begin
    dir_next = in_dir_i;
    if (!mode_2d) begin
      dir_next.dir[N] = d;
    end else if (Index2d >= 0) begin
      dir_next.dir[Index2dSafe][0] = d[0];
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
      out_x_o   <= x_next;
      out_dir_o <= dir_next;
    end
  end

endmodule
