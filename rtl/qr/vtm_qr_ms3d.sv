// vtm_qr_ms3d: one register stage of the Householder 3D CORDIC processor, one micro-rotation.
// Function: micro-rotation N (i = N + 1) of the specification's Householder 3D CORDIC, with
//   a_k = rs(x_k, i-1) and b_k = rs(x_k, 2i-1): x1' = x1 - b1 + s1 a2 + s2 a3,
//   x2' = x2 - s1 a1 - s1 s2 b3, x3' = x3 - s2 a1 - s1 s2 b2 (vtm_qr_mrot: carry-save sums, one
//   carry-propagate add each). A vectoring takes s1, s2 from the signs of x2, x3 and stores them
//   in the stage's direction register of its slot (S3 runs only RE passes: one set per slot);
//   rotations use the stored bits.
// Latency: 1 cycle. Handshakes: none.
module vtm_qr_ms3d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned N     = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Operation in
    input  logic                 in_valid_i,
    input  vtm_qr_op_t           in_op_i,
    input  vtm_qr_c_t      [2:0] in_x_i,
    input  vtm_qr_re_dir_t       in_dir_i,
    // Operation out, registered
    output logic                 out_valid_o,
    output vtm_qr_op_t           out_op_o,
    output vtm_qr_c_t      [2:0] out_x_o,
    output vtm_qr_re_dir_t       out_dir_o
);

  // vtm_qr_mrot takes the Householder 3D micro-rotation by its shift i - 1 = N.
  localparam int unsigned ShiftA = N;

  if (N >= CORDIC_H3_ITER) begin : gen_n_check
    $error("vtm_qr_ms3d: N must be below CORDIC_H3_ITER");
  end

  logic           [SLOTS-1:0][1:0] dir_q;
  logic           [      1:0]      d;
  vtm_qr_c_t      [      2:0]      x_next;
  vtm_qr_re_dir_t                  dir_next;

  assign d = in_op_i.vec ? {in_x_i[2][QR_C-1], in_x_i[1][QR_C-1]} : dir_q[in_op_i.slot];

  vtm_qr_mrot #(
      .LANES (3),
      .SHIFT (ShiftA),
      .HAS_2D(1'b0),
      .HAS_H3(1'b1)
  ) u_mr (
      .op_2d_i(1'b0),
      .op_h3_i(1'b1),
      .op_4d_i(1'b0),
      .dir_i  ({1'b0, d}),
      .x_i    (in_x_i),
      .x_o    (x_next)
  );

  always_comb begin
    dir_next = in_dir_i;
    dir_next.dir[N][1:0] = d;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_op_i.vec) begin
      dir_q[in_op_i.slot] <= d;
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
