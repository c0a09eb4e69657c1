// vtm_qr_ms4d: one register stage of the 4D/2D configurable CORDIC processor, COUNT chained
//   micro-rotations.
// Function: micro-rotations N .. N + COUNT - 1 of the 4D CORDIC of the specification (shift
//   QR_4D_SHIFT[n]): x1' = x1 + s1 r2 + s2 r3 + s3 r4, x2' = x2 - s1 r1 - s3 r3 + s2 r4,
//   x3' = x3 - s2 r1 + s3 r2 - s1 r4, x4' = x4 - s3 r1 - s2 r2 + s1 r3, r_k = rs(x_k, i), each
//   output one four-operand sum (vtm_qr_mrot: two carry-save levels, one carry-propagate add),
//   the second micro-rotation on the first one's result. In 2D mode (IM operations) micro-rotation
//   n performs 2D micro-rotation QR_4D_AS_2D[n] on (x1, x2) with the terms of x3 and x4 forced to
//   zero, or passes (x1, x2) through where that index is -1; x3 and x4 of an IM operation are
//   don't-care (the processor uses lanes 1 and 2 only). Directions: a vectoring takes s_k from
//   the signs of x2, x3, x4 before each micro-rotation (2D: s1 only) and stores them in the stage's
//   direction registers of its slot and pass kind: three bits per (slot, micro-rotation) for the
//   RE pass, one bit per (slot, row, micro-rotation) for the IM passes (none for a micro-rotation
//   that 2D mode passes through); rotations use the stored bits. The record's bits are read from
//   those registers when the vectoring leaves the processor (rd_*): a stage slot's registers are
//   written once per tile and pass kind (one RE vectoring, one IM vectoring per row), and the
//   slot takes no other tile before its last result is written.
// Latency: 1 cycle (the direction read: combinational). Handshakes: none.
module vtm_qr_ms4d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 3,
    parameter int unsigned N     = 0,
    parameter int unsigned COUNT = 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Operation in
    input  logic                            in_valid_i,
    input  vtm_qr_op_t                      in_op_i,
    input  vtm_qr_c_t  [          3:0]      in_x_i,
    // Operation out, registered
    output logic                            out_valid_o,
    output vtm_qr_op_t                      out_op_o,
    output vtm_qr_c_t  [          3:0]      out_x_o,
    // Stored directions of a slot (and IM row) for the record of a vectoring that leaves
    input  logic       [QR_SLOT_W-1:0]      rd_slot_i,
    input  logic       [ QR_SET_W-1:0]      rd_set_i,
    output logic       [    COUNT-1:0][2:0] rd_re_o,
    output logic       [    COUNT-1:0]      rd_im_o
);

  if ((COUNT < 1) || (COUNT > 2) || (N + COUNT > CORDIC_4D_ITER)) begin : gen_n_check
    $error("vtm_qr_ms4d: COUNT must be 1 or 2 and N + COUNT at most CORDIC_4D_ITER");
  end

  logic                                  mode_2d;
  vtm_qr_c_t [  COUNT:0][      3:0]      v;
  logic      [COUNT-1:0][      2:0]      d;
  logic      [SLOTS-1:0][COUNT-1:0][2:0] dir_re_q;

  assign mode_2d = (in_op_i.kind == QR_OP_IM);
  assign v[0]    = in_x_i;

  // A stage whose micro-rotations 2D mode passes through reads no IM directions.
  logic unused_rd_set;
  assign unused_rd_set = ^rd_set_i;

  // Direction registers of the RE pass: written by a vectoring, read by the rotations of its
  // slot.
  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_op_i.vec && !mode_2d) begin
      dir_re_q[in_op_i.slot] <= d;
    end
  end

  for (genvar j = 0; j < COUNT; j++) begin : gen_mr
    localparam int unsigned Shift = QR_4D_SHIFT[N+j];
    localparam int Index2d = QR_4D_AS_2D[N+j];
    logic [2:0] d_stored;

    if (Index2d >= 0) begin : gen_dir_im
      logic [SLOTS-1:0][QR_SETS-1:0] dir_im_q;
      always_ff @(posedge clk_i) begin
        if (in_valid_i && in_op_i.vec && mode_2d) begin
          dir_im_q[in_op_i.slot][in_op_i.set] <= d[j][0];
        end
      end
      assign d_stored = mode_2d ? {2'b00, dir_im_q[in_op_i.slot][in_op_i.set]}
                                : dir_re_q[in_op_i.slot][j];
      assign rd_im_o[j] = dir_im_q[rd_slot_i][rd_set_i];
    end else begin : gen_dir_pass
      // 2D mode passes this micro-rotation's operands through: its IM directions are never used.
      assign d_stored   = mode_2d ? 3'b000 : dir_re_q[in_op_i.slot][j];
      assign rd_im_o[j] = 1'b0;
    end
    assign rd_re_o[j] = dir_re_q[rd_slot_i][j];

    // The micro-rotation (vtm_qr_mrot): 4D for an RE operation; for an IM operation the 2D one
    // on lanes 0, 1, or none where 2D mode passes it. Lanes 2, 3 of an IM operation are not
    // used (the processor's output takes lanes 0, 1): LIVE, with only 2D and 4D arriving. A
    // vectoring's directions are the signs of the operands this micro-rotation receives (VEC;
    // in 2D mode only bit 0 is stored).
    vtm_qr_mrot #(
        .LANES  (4),
        .SHIFT  (Shift),
        .HAS_2D (Index2d >= 0),
        .HAS_H3 (1'b0),
        .HAS_4D (1'b1),
        .IN_NONE(1'b0),
        .IN_H3  (1'b0),
        .LIVE   (1'b1),
        .VEC    (1'b1)
    ) u_mr (
        .op_2d_i(mode_2d),
        .op_h3_i(1'b0),
        .op_4d_i(!mode_2d),
        .vec_i  (in_op_i.vec),
        .dir_i  (d_stored),
        .dir_o  (d[j]),
        .x_i    (v[j]),
        .x_o    (v[j+1])
    );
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
      out_op_o <= in_op_i;
      out_x_o  <= v[COUNT];
    end
  end

endmodule
