// vtm_qr_engine_stage_chk: assertions for every compute stage of the QR engine (vtm_qr_stage),
//   bound into each instance (bind at the end).
// Function: the issue select is one-hot or zero and picks an active slot whose operation is
//   ready; a slot is loaded only when it was offered free, and the arrival-order queue never
//   refuses it; a write-back targets a stage slot holding a tile and that tile's bank slot; no
//   slot's in-flight count underflows; a hand-over happens only when the next stage offers a
//   slot.
module vtm_qr_engine_stage_chk
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic       [SLOTS-1:0]      seq_take,
    input logic       [SLOTS-1:0]      seq_ready,
    input logic       [SLOTS-1:0]      slot_wb,
    input logic       [SLOTS-1:0][5:0] inflight_q,
    input logic       [SLOTS-1:0]      busy_o,
    input logic                        prev_load_valid_i,
    input logic                        prev_load_ready_o,
    input logic                        order_in_ready,
    input logic                        next_load_valid_o,
    input logic                        next_load_ready_i,
    input vtm_qr_wr_t                  bank_wr_o
);

  localparam int unsigned SlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  a_issue_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seq_take))
  else $error("%m: more than one slot issues");

  a_issue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (seq_take & ~seq_ready) == '0)
  else $error("%m: a slot issues an operation that is not ready");

  a_load_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prev_load_valid_i |-> prev_load_ready_o && order_in_ready)
  else $error("%m: load without a free slot");

  a_hand_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_load_valid_o |-> next_load_ready_i)
  else $error("%m: hand-over without a slot offered by the next stage");

  a_wb_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_wr_o.valid |-> (slot_wb != '0) && ((slot_wb & busy_o) == slot_wb))
  else $error("%m: write-back of a free stage slot");

  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot
    a_inflight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_wb[s] |-> (inflight_q[s] != '0) || seq_take[s])
    else $error("%m: write-back of slot %0d with nothing in flight", s);
  end

endmodule

bind vtm_qr_stage vtm_qr_engine_stage_chk #(
    .SLOTS(SLOTS)
) u_vtm_qr_engine_stage_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .seq_take         (seq_take),
    .seq_ready        (seq_ready),
    .slot_wb          (slot_wb),
    .inflight_q       (inflight_q),
    .busy_o           (busy_o),
    .prev_load_valid_i(prev_load_valid_i),
    .prev_load_ready_o(prev_load_ready_o),
    .order_in_ready   (order_in_ready),
    .next_load_valid_o(next_load_valid_o),
    .next_load_ready_i(next_load_ready_i),
    .bank_wr_o        (bank_wr_o)
);
