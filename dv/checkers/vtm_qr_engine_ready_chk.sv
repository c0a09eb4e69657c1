// vtm_qr_engine_ready_chk: assertions for the QR engine's operand readiness check
//   (vtm_qr_ready), on its connections in vtm_qr_engine, bound into every engine (bind at the
//   end).
// Function: an active requester names exactly one bank slot (its one-hot slot request); at most
//   one requester is active per bank slot (the check selects that requester's operation with a
//   one-hot select); the answer of an active requester is known.
module vtm_qr_engine_ready_chk
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter int unsigned REQS       = 8,
    parameter int unsigned BANK_SLOTS = QR_BANK_SLOTS
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [REQS-1:0]                 req_valid_i,
    input logic [REQS-1:0][BANK_SLOTS-1:0] req_slot_i,
    input logic [REQS-1:0]                 req_ok_o
);

  logic [BANK_SLOTS-1:0][REQS-1:0] sel;

  always_comb begin
    for (int unsigned b = 0; b < BANK_SLOTS; b++) begin
      for (int unsigned r = 0; r < REQS; r++) begin
        sel[b][r] = req_valid_i[r] && req_slot_i[r][b];
      end
    end
  end

  for (genvar r = 0; r < REQS; r++) begin : gen_req
    a_slot_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[r] |-> $onehot(
        req_slot_i[r]
    ))
    else $error("%m: requester %0d names bank slots %b", r, req_slot_i[r]);

    a_ok_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i[r] |-> !$isunknown(
        req_ok_o[r]
    ))
    else $error("%m: readiness of requester %0d unknown", r);
  end

  for (genvar b = 0; b < BANK_SLOTS; b++) begin : gen_slot
    a_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel[b]))
    else $error("%m: more than one active requester for bank slot %0d", b);
  end

endmodule

bind vtm_qr_engine vtm_qr_engine_ready_chk #(
    .REQS      (RdyReqs),
    .BANK_SLOTS(BankSlots)
) u_vtm_qr_engine_ready_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(rdy_valid),
    .req_slot_i (rdy_slot),
    .req_ok_o   (rdy_ok)
);
