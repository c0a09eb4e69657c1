// vtm_rep_ms2d: one register stage of the replay's 2D rotation processor, two chained
//   micro-rotations.
// Function: micro-rotations n = SHIFT and SHIFT + 1 (shift i = n) of the specification's 2D
//   CORDIC in rotation, x' = x + s * rs(y, i), y' = y - s * rs(x, i), with s = 1 - 2d from the
//   direction bits in_dir_i[1:0] (bit 0 for n = SHIFT). A beat whose in_act_i is low passes its
//   operands through unchanged (the shifted terms are forced to zero). The direction bits of the
//   later stages leave shifted down by two, so every stage reads bits [1:0].
// Latency: 1 cycle. Handshakes: none (the pipeline never stalls).
module vtm_rep_ms2d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SHIFT = 0,
    parameter int unsigned TAG_W = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Beat in
    input  logic                           in_valid_i,
    input  logic                           in_act_i,
    input  logic                           in_coarse_i,
    input  logic      [CORDIC_2D_ITER-1:0] in_dir_i,
    input  vtm_qr_c_t                      in_x_i,
    input  vtm_qr_c_t                      in_y_i,
    input  logic      [         TAG_W-1:0] in_tag_i,
    // Beat out, registered
    output logic                           out_valid_o,
    output logic                           out_act_o,
    output logic                           out_coarse_o,
    output logic      [CORDIC_2D_ITER-1:0] out_dir_o,
    output vtm_qr_c_t                      out_x_o,
    output vtm_qr_c_t                      out_y_o,
    output logic      [         TAG_W-1:0] out_tag_o
);

  if (SHIFT + 1 >= CORDIC_2D_ITER) begin : gen_shift_check
    $error("vtm_rep_ms2d: SHIFT + 1 must be below CORDIC_2D_ITER");
  end

  vtm_qr_term_t tx0;
  vtm_qr_term_t ty0;
  vtm_qr_term_t tx1;
  vtm_qr_term_t ty1;
  vtm_qr_c_t    x1;
  vtm_qr_c_t    y1;
  vtm_qr_c_t    x2;
  vtm_qr_c_t    y2;

  // First micro-rotation, then the second on its results; inactive beats add zero terms.
  always_comb begin
    tx0 = '0;
    ty0 = '0;
    if (in_act_i) begin
      tx0 = qr_term(in_y_i, SHIFT, in_dir_i[0]);
      ty0 = qr_term(in_x_i, SHIFT, ~in_dir_i[0]);
    end
    x1  = qr_add(in_x_i, tx0.val, tx0.cin);
    y1  = qr_add(in_y_i, ty0.val, ty0.cin);
    tx1 = '0;
    ty1 = '0;
    if (in_act_i) begin
      tx1 = qr_term(y1, SHIFT + 1, in_dir_i[1]);
      ty1 = qr_term(x1, SHIFT + 1, ~in_dir_i[1]);
    end
    x2 = qr_add(x1, tx1.val, tx1.cin);
    y2 = qr_add(y1, ty1.val, ty1.cin);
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
      out_act_o    <= in_act_i;
      out_coarse_o <= in_coarse_i;
      out_dir_o    <= in_dir_i >> 2;
      out_x_o      <= x2;
      out_y_o      <= y2;
      out_tag_o    <= in_tag_i;
    end
  end

endmodule
