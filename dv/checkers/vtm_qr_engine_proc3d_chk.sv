// vtm_qr_engine_proc3d_chk: assertions for the QR engine's folded Householder 3D processor
//   (vtm_qr_proc3d), bound into it (bind at the end).
// Function: no operation is issued while the processor is not ready; the first micro-rotation
//   stage never gets a new operation and a returning one in the same cycle; every operation
//   leaves after its second pass, as many as entered.
module vtm_qr_engine_proc3d_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic in_ready_o,
    input logic p0_valid_q,
    input logic recirc,
    input logic leave
);

  a_issue_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o)
  else $error("%m: an operation issued while the processor is not ready");

  a_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p0_valid_q && recirc))
  else $error("%m: a new and a returning operation meet at the first stage");

  // Operations entered minus operations that left after their second pass: never negative,
  // and at most nine (the ring of nine stages holds one operation each).
  int unsigned inside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 0;
    end else begin
      inside_q <= inside_q + (p0_valid_q ? 1 : 0) - (leave ? 1 : 0);
    end
  end

  a_leave_balanced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(leave && (inside_q == 0)))
  else $error("%m: an operation left that never entered");

  a_inside_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_q <= 9)
  else $error("%m: more operations inside the micro-rotation stages than two passes hold");

endmodule

bind vtm_qr_proc3d vtm_qr_engine_proc3d_chk u_vtm_qr_engine_proc3d_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .p0_valid_q(p0_valid_q),
    .recirc    (recirc),
    .leave     (leave)
);
