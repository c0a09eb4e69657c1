// vtm_wrr_arb_chk: assertions for vtm_wrr_arb, bound by vtm_wrr_arb_bind.sv.
// Function: grant one-hot or zero, only to a requester, never zero while someone requests,
//   grant_idx_o matching grant_o, and a requester that keeps requesting is granted before
//   (N-1) * (2^WEIGHT_W - 1) grants to others have been taken.
// The properties of one expression are the ones that dv/formal/vtm_wrr_arb_fv.sv proves.
module vtm_wrr_arb_chk #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4,
    localparam int IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [   N-1:0]               req_i,
    input logic [   N-1:0][WEIGHT_W-1:0] weight_i,
    input logic [   N-1:0]               grant_o,
    input logic [IdxW-1:0]               grant_idx_o,
    input logic                          advance_i
);

  localparam int unsigned WaitBound = (N - 1) * ((2 ** WEIGHT_W) - 1);
  localparam int WaitW = $clog2(WaitBound + 2);

  logic                    taken;
  logic [N-1:0][WaitW-1:0] wait_cnt_q;

  assign taken = advance_i && (grant_o != '0);

  // Grants to others taken while requester i keeps requesting without being served.
  for (genvar i = 0; i < N; i++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_cnt_q[i] <= '0;
      end else if (!req_i[i] || (taken && grant_o[i])) begin
        wait_cnt_q[i] <= '0;
      end else if (taken && (wait_cnt_q[i] != '1)) begin
        wait_cnt_q[i] <= wait_cnt_q[i] + 1'b1;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_cnt_q[i] <= WaitBound)
    else $error("%m: requester %0d waited %0d taken grants", i, wait_cnt_q[i]);
  end

  a_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("%m: grant %b not one-hot", grant_o);

  a_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0)
  else $error("%m: grant %b to a non-requester, req %b", grant_o, req_i);

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> grant_o != '0)
  else $error("%m: requests %b and no grant", req_i);

  a_grant_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o != '0 |-> grant_o[grant_idx_o])
  else $error("%m: grant_idx_o %0d does not match grant %b", grant_idx_o, grant_o);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i, advance_i, grant_o, grant_idx_o}
  ))
  else $error("%m: request, advance or grant is X out of reset");

endmodule
