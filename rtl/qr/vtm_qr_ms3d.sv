// vtm_qr_ms3d: one register stage of the Householder 3D CORDIC processor, COUNT chained
//   micro-rotations.
// Function: micro-rotations N .. N + COUNT - 1 (micro-rotation n has i = n + 1) of the
//   specification's Householder 3D CORDIC, with a_k = rs(x_k, i-1) and b_k = rs(x_k, 2i-1):
//   x1' = x1 - b1 + s1 a2 + s2 a3, x2' = x2 - s1 a1 - s1 s2 b3, x3' = x3 - s2 a1 - s1 s2 b2
//   (vtm_qr_mrot: carry-save sums, one carry-propagate add each), the second micro-rotation on
//   the first one's result. A vectoring takes s1, s2 from the signs of x2, x3 before each
//   micro-rotation and stores them in the stage's direction register of its slot and
//   micro-rotation (S3 runs only RE passes: one set per slot); rotations use the stored bits.
//   The record's bits are read from those registers when the vectoring leaves the processor
//   (rd_*): a stage slot's registers are written once per tile (one RE vectoring), and the slot
//   takes no other tile before its last result is written.
// Latency: 1 cycle (the direction read: combinational). Handshakes: none.
module vtm_qr_ms3d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned N     = 0,
    parameter int unsigned COUNT = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Operation in
    input  logic                            in_valid_i,
    input  vtm_qr_op_t                      in_op_i,
    input  vtm_qr_c_t  [          2:0]      in_x_i,
    // Operation out, registered
    output logic                            out_valid_o,
    output vtm_qr_op_t                      out_op_o,
    output vtm_qr_c_t  [          2:0]      out_x_o,
    // Stored directions of a slot, for the record of a vectoring that leaves
    input  logic       [QR_SLOT_W-1:0]      rd_slot_i,
    output logic       [    COUNT-1:0][1:0] rd_dir_o
);

  if ((COUNT < 1) || (COUNT > 2) || (N + COUNT > CORDIC_H3_ITER)) begin : gen_n_check
    $error("vtm_qr_ms3d: COUNT must be 1 or 2 and N + COUNT at most CORDIC_H3_ITER");
  end

  logic      [SLOTS-1:0][COUNT-1:0][1:0] dir_q;
  logic      [COUNT-1:0][      1:0]      d;
  vtm_qr_c_t [  COUNT:0][      2:0]      v;

  assign v[0] = in_x_i;

  // vtm_qr_mrot takes the Householder 3D micro-rotation by its shift i - 1 = n.
  for (genvar j = 0; j < COUNT; j++) begin : gen_mr
    assign d[j] = in_op_i.vec ? {v[j][2][QR_C-1], v[j][1][QR_C-1]} : dir_q[in_op_i.slot][j];

    vtm_qr_mrot #(
        .LANES (3),
        .SHIFT (N + j),
        .HAS_2D(1'b0),
        .HAS_H3(1'b1)
    ) u_mr (
        .op_2d_i(1'b0),
        .op_h3_i(1'b1),
        .op_4d_i(1'b0),
        .dir_i  ({1'b0, d[j]}),
        .x_i    (v[j]),
        .x_o    (v[j+1])
    );
  end

  // Direction registers: written by a vectoring, read by the rotations of its slot.
  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_op_i.vec) begin
      dir_q[in_op_i.slot] <= d;
    end
  end

  assign rd_dir_o = dir_q[rd_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      out_op_o <= in_op_i;
      out_x_o  <= v[COUNT];
    end
  end

endmodule
