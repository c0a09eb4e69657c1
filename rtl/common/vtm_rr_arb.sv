// vtm_rr_arb: round-robin arbiter.
// Function: grant_o is one-hot (or zero when nothing requests) and combinational from req_i and
//   the priority state: the lowest requester at or above the priority pointer, else the lowest
//   requester. advance_i says the grant was taken; the pointer then moves past the granted
//   requester, so a requester that keeps requesting waits for at most N-1 taken grants.
// Latency: grant in the same cycle as the request.
// Handshakes: none; advance_i with no grant leaves the priority unchanged.
// Reset: the priority state resets to requester 0 first.
module vtm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Requests and grant
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] grant_o,
    output logic [IdxW-1:0] grant_idx_o,
    // The grant was taken
    input  logic            advance_i
);

  if (N < 1) begin : gen_n_check
    $error("vtm_rr_arb: N must be at least 1");
  end

  localparam logic [N-1:0] ReqOne = 1;

  logic [   N-1:0] prio_mask_q;
  logic [   N-1:0] prio_mask_d;
  logic [   N-1:0] req_masked;
  logic [   N-1:0] req_pick;
  logic [   N-1:0] grant;
  logic [IdxW-1:0] grant_idx;

  // Lowest set bit of the requests above the pointer, else of all requests: x & -x.
  always_comb begin
    req_masked = req_i & prio_mask_q;
    req_pick   = (req_masked != '0) ? req_masked : req_i;
    grant      = req_pick & (~req_pick + ReqOne);
  end

  always_comb begin
    grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_idx = grant_idx | IdxW'(i);
      end
    end
  end

  // Taken grant: the requesters strictly above the granted one come first next time.
  always_comb begin
    prio_mask_d = prio_mask_q;
    if (advance_i && (grant != '0)) begin
      prio_mask_d = ~(grant | (grant - ReqOne));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '1;
    end else begin
      prio_mask_q <= prio_mask_d;
    end
  end

  assign grant_o     = grant;
  assign grant_idx_o = grant_idx;

endmodule
