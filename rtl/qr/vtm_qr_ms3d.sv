// vtm_qr_ms3d: one register stage of the folded Householder 3D CORDIC processor, COUNT
//   chained micro-rotations in each of the two passes of an operation through the stages.
// Function: in the first pass (in_pass_b_i low) micro-rotations N_A .. N_A + COUNT - 1, in the
//   second pass N_B .. N_B + COUNT_B - 1 (the others of the stage leave the lanes unchanged) of
//   the specification's Householder 3D CORDIC, micro-rotation n with i = n + 1, a_k =
//   rs(x_k, i-1), b_k = rs(x_k, 2i-1): x1' = x1 - b1 + s1 a2 + s2 a3, x2' = x2 - s1 a1 - s1 s2 b3,
//   x3' = x3 - s2 a1 - s1 s2 b2 (vtm_qr_mrot3s: the shift selected per term, carry-save sums,
//   one carry-propagate add each), each on the previous one's result. A vectoring takes s1, s2
//   from the signs of x2, x3 before each micro-rotation and stores them in the stage's
//   direction register of its slot, pass and micro-rotation (S3 runs only RE passes: one set
//   per slot); rotations use the stored bits. The record's bits are read from those registers
//   when the vectoring leaves the processor (rd_*): a stage slot's registers are written once
//   per tile (one RE vectoring), and the slot takes no other tile before its last result is
//   written.
// Latency: 1 cycle (the direction read: combinational). Handshakes: none.
module vtm_qr_ms3d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS   = 2,
    parameter int unsigned N_A     = 0,
    parameter int unsigned N_B     = 9,
    parameter int unsigned COUNT   = 2,
    parameter int unsigned COUNT_B = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Operation in: pass (0 first, 1 second)
    input  logic                            in_valid_i,
    input  vtm_qr_op_t                      in_op_i,
    input  logic                            in_pass_b_i,
    input  vtm_qr_c_t  [          2:0]      in_x_i,
    // Operation out, registered
    output logic                            out_valid_o,
    output vtm_qr_op_t                      out_op_o,
    output logic                            out_pass_b_o,
    output vtm_qr_c_t  [          2:0]      out_x_o,
    // Stored directions of a slot, for the record of a vectoring that leaves
    input  logic       [QR_SLOT_W-1:0]      rd_slot_i,
    output logic       [    COUNT-1:0][1:0] rd_dir_a_o,
    output logic       [    COUNT-1:0][1:0] rd_dir_b_o
);

  if ((COUNT < 1) || (COUNT > 2) || (COUNT_B > COUNT) || (N_A + COUNT > CORDIC_H3_ITER) ||
      (N_B + COUNT_B > CORDIC_H3_ITER)) begin : gen_n_check
    $error("vtm_qr_ms3d: COUNT 1 or 2, COUNT_B at most COUNT, micro-rotations in range");
  end

  logic      [SLOTS-1:0][COUNT-1:0][1:0] dir_a_q;
  logic      [SLOTS-1:0][COUNT-1:0][1:0] dir_b_q;
  logic      [COUNT-1:0][      1:0]      d;
  vtm_qr_c_t [  COUNT:0][      2:0]      v;

  assign v[0] = in_x_i;

  for (genvar j = 0; j < COUNT; j++) begin : gen_mr
    logic [1:0] d_stored;
    assign d_stored = in_pass_b_i ? dir_b_q[in_op_i.slot][j] : dir_a_q[in_op_i.slot][j];
    assign d[j] = in_op_i.vec ? {v[j][2][QR_C-1], v[j][1][QR_C-1]} : d_stored;

    vtm_qr_mrot3s #(
        .SHIFT_A(N_A + j),
        .SHIFT_B((j < COUNT_B) ? N_B + j : 0),
        .HAS_B  (j < COUNT_B)
    ) u_mr (
        .sel_b_i(in_pass_b_i),
        .dir_i  (d[j]),
        .x_i    (v[j]),
        .x_o    (v[j+1])
    );
  end

  // Direction registers: written by a vectoring in its pass, read by the rotations of its slot.
  // A micro-rotation the second pass does not have keeps its register unused.
  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_op_i.vec && !in_pass_b_i) begin
      dir_a_q[in_op_i.slot] <= d;
    end
    if (in_valid_i && in_op_i.vec && in_pass_b_i) begin
      dir_b_q[in_op_i.slot] <= d;
    end
  end

  assign rd_dir_a_o = dir_a_q[rd_slot_i];
  assign rd_dir_b_o = dir_b_q[rd_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      out_op_o     <= in_op_i;
      out_pass_b_o <= in_pass_b_i;
      out_x_o      <= v[COUNT];
    end
  end

endmodule
