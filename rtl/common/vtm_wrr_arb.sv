// vtm_wrr_arb: weighted round-robin arbiter.
// Function: round-robin like vtm_rr_arb, but the granted requester keeps the grant for up to
//   weight_i[idx] taken grants (a weight of 0 counts as 1) while it keeps requesting; then the
//   priority pointer moves past it. A holder that stops requesting loses its remaining grants and
//   the pointer moves past it too, so a requester that keeps requesting waits for at most
//   (N-1) * (2^WEIGHT_W - 1) taken grants. grant_o is one-hot or zero and combinational from
//   req_i and the priority state.
// Latency: grant in the same cycle as the request.
// Handshakes: none; advance_i says the grant was taken, advance_i with no grant is ignored.
// Reset: the priority state resets to requester 0 first, with no holder.
module vtm_wrr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4,
    localparam int IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Requests, weights and grant
    input  logic [   N-1:0]               req_i,
    input  logic [   N-1:0][WEIGHT_W-1:0] weight_i,
    output logic [   N-1:0]               grant_o,
    output logic [IdxW-1:0]               grant_idx_o,
    // The grant was taken
    input  logic                          advance_i
);

  if (N < 1) begin : gen_n_check
    $error("vtm_wrr_arb: N must be at least 1");
  end
  if (WEIGHT_W < 1) begin : gen_weight_check
    $error("vtm_wrr_arb: WEIGHT_W must be at least 1");
  end

  localparam logic [N-1:0] ReqOne = 1;
  localparam logic [WEIGHT_W-1:0] WeightOne = 1;

  logic [       N-1:0] prio_mask_q;
  logic [       N-1:0] prio_mask_d;
  logic [       N-1:0] req_masked;
  logic [       N-1:0] req_pick;
  logic [       N-1:0] grant;
  logic [    IdxW-1:0] grant_idx;
  logic [       N-1:0] holder_q;  // one-hot holder of a weighted run, zero when none
  logic [       N-1:0] holder_d;
  logic                holder_drop;
  logic [WEIGHT_W-1:0] run_cnt_q;
  logic [WEIGHT_W-1:0] run_cnt_d;
  logic [WEIGHT_W-1:0] run_base;
  logic [WEIGHT_W-1:0] run_next;
  logic [WEIGHT_W-1:0] weight_sel;
  logic [WEIGHT_W-1:0] weight_eff;
  logic                run_done;

  // Lowest set bit of the requests at or above the pointer, else of all requests: x & -x.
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

  // Grants taken so far by the current holder, and the weight of the granted requester.
  always_comb begin
    weight_sel = weight_i[grant_idx];
    weight_eff = (weight_sel == '0) ? WeightOne : weight_sel;
    run_base   = (holder_q == grant) ? run_cnt_q : '0;
    run_next   = run_base + WeightOne;
    run_done   = (run_next >= weight_eff);
  end

  // Taken grant: keep the pointer on the holder until its run is done, then move past it. A
  // holder that stops requesting ends its run and the pointer moves past it.
  always_comb begin
    holder_drop = (holder_q != '0) && ((holder_q & req_i) == '0);
    prio_mask_d = prio_mask_q;
    holder_d    = holder_q;
    run_cnt_d   = run_cnt_q;
    if (holder_drop) begin
      prio_mask_d = ~(holder_q | (holder_q - ReqOne));
      holder_d    = '0;
      run_cnt_d   = '0;
    end
    if (advance_i && (grant != '0)) begin
      if (run_done) begin
        prio_mask_d = ~(grant | (grant - ReqOne));
        holder_d    = '0;
        run_cnt_d   = '0;
      end else begin
        prio_mask_d = ~(grant - ReqOne);
        holder_d    = grant;
        run_cnt_d   = run_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '1;
      holder_q    <= '0;
      run_cnt_q   <= '0;
    end else begin
      prio_mask_q <= prio_mask_d;
      holder_q    <= holder_d;
      run_cnt_q   <= run_cnt_d;
    end
  end

  assign grant_o     = grant;
  assign grant_idx_o = grant_idx;

endmodule
