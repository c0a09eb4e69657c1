// vtm_qr_ms2d: one register stage of a 2D CORDIC processor, COUNT chained micro-rotations.
// Function: micro-rotations n = SHIFT .. SHIFT + COUNT - 1 (shift i = n) of the 2D CORDIC of
//   the specification, x' = x + s * rs(y, i), y' = y - s * rs(x, i), each on the previous one's
//   result. A vectoring takes s from the sign of y before each micro-rotation (sgn(0) = +1) and
//   stores the stage's direction bits in its direction register of its (slot, set) (SLOTS x SETS
//   registers; with one slot or one set the operation's index is ignored); a rotation of the same
//   set uses the stored bits (implicit angle transfer). The in-order pipeline makes every
//   rotation of a pass reach this stage after its vectoring has left it. For the direction
//   record, with DIR_CARRY the direction bits travel with a vectoring to the register bank
//   (out_dir_o); without it out_dir_o is zero and rd_dir_o gives the stored bits of a
//   (slot, set) (rd_*), read when the vectoring leaves the processor. The micro-rotations and
//   the vectoring's directions are vtm_qr_mrot's, as in the rotation replay.
// Latency: 1 cycle (the direction read: combinational). Handshakes: none (the pipeline never
//   stalls).
module vtm_qr_ms2d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS     = 2,
    parameter int unsigned SETS      = QR_SETS,
    parameter int unsigned SHIFT     = 0,
    parameter int unsigned COUNT     = 2,
    parameter bit          DIR_CARRY = 1'b1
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
    output logic       [CORDIC_2D_ITER-1:0] out_dir_o,
    // Stored directions of a (slot, set), for the record of a vectoring that leaves
    input  logic       [     QR_SLOT_W-1:0] rd_slot_i,
    input  logic       [      QR_SET_W-1:0] rd_set_i,
    output logic       [         COUNT-1:0] rd_dir_o
);

  localparam int unsigned DirSlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned DirSetW = (SETS > 1) ? $clog2(SETS) : 1;

  if ((COUNT < 1) || (SHIFT + COUNT > CORDIC_2D_ITER) || (SLOTS > QR_SLOT_MAX) ||
      (SETS > QR_SETS)) begin : gen_param_check
    $error("vtm_qr_ms2d: SHIFT + COUNT at most CORDIC_2D_ITER, SLOTS and SETS in range");
  end

  logic      [         SLOTS-1:0][SETS-1:0][COUNT-1:0] dir_q;
  logic      [      DirSlotW-1:0]                      dslot;
  logic      [       DirSetW-1:0]                      dset;
  logic      [         COUNT-1:0]                      dir_stored;
  logic      [         COUNT-1:0]                      d;
  vtm_qr_c_t [           COUNT:0][     1:0]            v;
  logic      [CORDIC_2D_ITER-1:0]                      dir_next;

  assign dslot = (SLOTS > 1) ? in_op_i.slot[DirSlotW-1:0] : '0;
  assign dset = (SETS > 1) ? in_op_i.set[DirSetW-1:0] : '0;
  assign dir_stored = dir_q[dslot][dset];
  assign rd_dir_o = dir_q[(SLOTS > 1) ? rd_slot_i[DirSlotW-1:0] : '0]
                         [(SETS > 1) ? rd_set_i[DirSetW-1:0] : '0];

  // The micro-rotations (vtm_qr_mrot, lane 0 x, lane 1 y, 2D only); in vectoring each
  // direction is the sign of the y it turns, from the previous one's result (VEC).
  assign v[0][0] = in_x_i;
  assign v[0][1] = in_y_i;

  for (genvar j = 0; j < COUNT; j++) begin : gen_mr
    logic [2:0] d_used;

    vtm_qr_mrot #(
        .LANES  (2),
        .SHIFT  (SHIFT + j),
        .IN_NONE(1'b0),
        .IN_H3  (1'b0),
        .IN_4D  (1'b0),
        .VEC    (1'b1)
    ) u_mr (
        .op_2d_i(1'b1),
        .op_h3_i(1'b0),
        .op_4d_i(1'b0),
        .vec_i  (in_op_i.vec),
        .dir_i  ({2'b00, dir_stored[j]}),
        .dir_o  (d_used),
        .x_i    (v[j]),
        .x_o    (v[j+1])
    );

    assign d[j] = d_used[0];
    logic unused_d;
    assign unused_d = ^d_used[2:1];
  end

  always_comb begin
    dir_next = in_dir_i;
    dir_next[SHIFT+:COUNT] = d;
  end

  // Direction registers: written by a vectoring, read by the rotations of its set.
  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_op_i.vec) begin
      dir_q[dslot][dset] <= d;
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
      out_op_o <= in_op_i;
      out_x_o  <= v[COUNT][0];
      out_y_o  <= v[COUNT][1];
    end
  end

  if (DIR_CARRY) begin : gen_dir_carry
    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        out_dir_o <= dir_next;
      end
    end
  end else begin : gen_dir_read
    assign out_dir_o = '0;
    logic unused_dir_next;
    assign unused_dir_next = ^dir_next;
  end

  // With one slot or one set the read index is ignored.
  logic unused_rd;
  assign unused_rd = ^{rd_slot_i, rd_set_i};

endmodule
