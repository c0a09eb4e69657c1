// vtm_wrr_arb_fv: formal properties of vtm_wrr_arb, bound into the cell for SymbiYosys
// (vtm_wrr_arb.sby). Each property is one expression. req_i and advance_i are free; weight_i is
// free in every cycle, or, with WRR_FV_FIXED defined, one free value for the whole
// run. A weight of 0 counts as 1 (the header).
// The turn model follows the header: a taken grant to the requester of the open turn adds one
// to the turn, any other taken grant opens a new turn of one; a turn is over when its length
// reaches the requester's weight (as it is at that taken grant) or when its requester stops
// requesting. The expected grant is then: the lowest requester before the first taken grant
// after reset (requester 0 first); the turn's requester while its turn is open and it
// requests; else the first requester after the last turn's requester in round-robin order (the
// pointer moved past it), that requester itself only when nobody else requests.
// No starvation: a requester i that keeps requesting waits for at most (N-1) * (2^WEIGHT_W - 1)
// taken grants to others (the header's bound). Per other requester j, while i waits: j gets one
// turn at most (a later grant to j continues that turn) and at most 2^WEIGHT_W - 1 grants, with
// fixed weights at most its weight (the weights honoured over a round). With
// WRR_FV_SUM defined as well, the sum of the other requesters' weights bounds the wait
// (proved for the small sizes only: for 8 requesters the solver does not finish in minutes).
// The properties on internal state (pointer mask, holder and run count agree with the turn
// model; where each other requester stands; the grants still ahead of each waiting requester)
// make the induction step hold.
module vtm_wrr_arb_fv #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4,
    localparam int IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [       N-1:0]               req_i,
    input logic [       N-1:0][WEIGHT_W-1:0] weight_i,
    input logic [       N-1:0]               grant_o,
    input logic [    IdxW-1:0]               grant_idx_o,
    input logic                              advance_i,
    // Internal state of the cell
    input logic [       N-1:0]               prio_mask_q,
    input logic [       N-1:0]               holder_q,
    input logic [WEIGHT_W-1:0]               run_cnt_q
);

  localparam logic [N-1:0] ReqOne = 1;
  localparam int unsigned WeightMax = (2 ** WEIGHT_W) - 1;
  localparam int unsigned HeaderBound = (N - 1) * WeightMax;
  localparam int WaitW = $clog2(HeaderBound + 2);
  localparam int SumW = $clog2(2 * N * WeightMax + 1);  // no overflow in wait + ahead
`ifdef WRR_FV_FIXED
  localparam bit Fixed = 1'b1;
`else
  localparam bit Fixed = 1'b0;
`endif
`ifdef WRR_FV_SUM
  localparam bit RoundSum = Fixed;
`else
  localparam bit RoundSum = 1'b0;
`endif

  logic                          init_q = 1'b1;
  logic                          taken;
  logic [     N-1:0][ WaitW-1:0] wait_cnt_q;
  logic [     N-1:0][WEIGHT_W:0] w_eff;  // effective weight, 0 counts as 1
  logic [     N-1:0][WEIGHT_W:0] cap;  // most grants of one turn: weight if fixed, else max
  logic [     N-1:0][WEIGHT_W:0] cap_sum;  // the same, in the sums (max unless RoundSum)
  // Turn model
  logic                          any_q;  // a grant was taken since reset
  logic                          open_q;  // the turn of last_q is open
  logic [  IdxW-1:0]             last_q;  // requester of the last turn
  logic [WEIGHT_W:0]             len_q;  // taken grants in the open turn
  logic [WEIGHT_W:0]             len_next;
  logic [     N-1:0]             last_oh;
  logic [     N-1:0]             expect_grant;
  logic [     N-1:0]             lowest_req;
  logic [     N-1:0][  SumW-1:0] bound;  // sum of cap_sum over the others
  logic [     N-1:0][  SumW-1:0] ahead;  // grants others may take before i

`ifdef WRR_FV_FIXED
  // A register with no reset and no initial value that keeps its value: free in the first step,
  // constant after it (read_slang leaves the anyconst attribute without effect).
  logic [N-1:0][WEIGHT_W-1:0] weight_c_q;
  always_ff @(posedge clk_i) begin
    weight_c_q <= weight_c_q;
  end
  always_comb begin
    assume (weight_i == weight_c_q);
  end
`endif

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  assign taken = advance_i && (grant_o != '0);

  always_comb begin
    for (int unsigned j = 0; j < N; j++) begin
      w_eff[j]   = (weight_i[j] == '0) ? (WEIGHT_W + 1)'(1) : (WEIGHT_W + 1)'(weight_i[j]);
      cap[j]     = Fixed ? w_eff[j] : (WEIGHT_W + 1)'(WeightMax);
      cap_sum[j] = RoundSum ? w_eff[j] : (WEIGHT_W + 1)'(WeightMax);
    end
  end

  // The turn model.
  assign len_next = (open_q && grant_idx_o == last_q) ? len_q + 1'b1 : (WEIGHT_W + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q  <= 1'b0;
      open_q <= 1'b0;
      last_q <= '0;
      len_q  <= '0;
    end else if (taken) begin
      any_q  <= 1'b1;
      last_q <= grant_idx_o;
      len_q  <= len_next;
      open_q <= len_next < w_eff[grant_idx_o];
    end else if (open_q && !req_i[last_q]) begin
      open_q <= 1'b0;
    end
  end

  assign last_oh    = ReqOne << last_q;
  assign lowest_req = req_i & (~req_i + ReqOne);

  always_comb begin
    logic found;
    expect_grant = '0;
    found        = 1'b0;
    if (!any_q) begin
      expect_grant = lowest_req;
    end else if (open_q && req_i[last_q]) begin
      expect_grant = last_oh;
    end else begin
      for (int unsigned k = 1; k <= N; k++) begin
        if (!found && req_i[(int'(last_q)+k)%N]) begin
          expect_grant = ReqOne << ((int'(last_q) + k) % N);
          found        = 1'b1;
        end
      end
    end
  end

  // Grants to others that may still be taken before requester i is served, from the model:
  // the rest of the open turn, then one turn of each requester between the last turn's
  // requester and i in round-robin order; with no grant taken since reset, one turn of each
  // requester below i.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      bound[i] = '0;
      ahead[i] = '0;
      for (int unsigned j = 0; j < N; j++) begin
        int unsigned dist_j;
        int unsigned dist_i;
        logic        between;
        // j comes after last_q and before i: (j - last_q) mod N below (i - last_q) mod N, where
        // last_q itself counts as N for i (a whole round) and is never between.
        dist_j  = (j + N - int'(last_q)) % N;
        dist_i  = (i + N - int'(last_q)) % N;
        between = (dist_j != 0) && (dist_j < ((dist_i == 0) ? N : dist_i));
        if (j != i) begin
          bound[i] += SumW'(cap_sum[j]);
          if (!any_q ? (j < i) : between) begin
            ahead[i] += SumW'(cap_sum[j]);
          end
        end
      end
      if (any_q && open_q && int'(last_q) != i) begin
        ahead[i] += SumW'(cap_sum[last_q] - len_q);
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_wait
    // Grants to others taken while requester i keeps requesting without being served.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_cnt_q[i] <= '0;
      end else if (!req_i[i] || (taken && grant_o[i])) begin
        wait_cnt_q[i] <= '0;
      end else if (taken && (wait_cnt_q[i] != '1)) begin
        wait_cnt_q[i] <= wait_cnt_q[i] + 1'b1;
      end
    end

    p_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_cnt_q[i] <= HeaderBound);
    p_int_wait_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_i[i] || SumW'(wait_cnt_q[i]) + ahead[i] <= bound[i]);
    if (RoundSum) begin : gen_round_sum
      p_wait_round :
      assert property (@(posedge clk_i) disable iff (!rst_ni) SumW'(wait_cnt_q[i]) <= bound[i]);
    end

    // The same per other requester j: had_turn_q[j] says that j was granted while i waits,
    // grants_q[j] counts those grants.
    logic [N-1:0]             had_turn_q;
    logic [N-1:0][WEIGHT_W:0] grants_q;

    for (genvar j = 0; j < N; j++) begin : gen_pair
      if (j == i) begin : gen_self
        assign had_turn_q[j] = 1'b0;
        assign grants_q[j]   = '0;
      end else begin : gen_other
        int unsigned dist_j;
        int unsigned dist_i;
        logic        behind;  // the pointer reaches i before j (j is last_q or comes after i)

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            had_turn_q[j] <= 1'b0;
            grants_q[j]   <= '0;
          end else if (!req_i[i] || (taken && grant_o[i])) begin
            had_turn_q[j] <= 1'b0;
            grants_q[j]   <= '0;
          end else if (taken && grant_o[j]) begin
            had_turn_q[j] <= 1'b1;
            if (grants_q[j] != '1) begin
              grants_q[j] <= grants_q[j] + 1'b1;
            end
          end
        end

        assign dist_j = (j + N - int'(last_q)) % N;
        assign dist_i = (i + N - int'(last_q)) % N;
        assign behind = (dist_j == 0) || (dist_i != 0 && dist_j > dist_i);

        // One turn of j while i waits; its grants within j's weight (or the maximum).
        p_one_turn :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(req_i[i] && had_turn_q[j] && taken && grant_o[j]) || (open_q && last_q == j));
        p_turn_weight :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !req_i[i] || grants_q[j] <= cap[j]);
        p_int_no_turn :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !req_i[i] || had_turn_q[j] || grants_q[j] == '0);
        p_int_open_turn :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(req_i[i] && had_turn_q[j] && open_q && last_q == j) || grants_q[j] <= len_q);
        p_int_past_turn :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(req_i[i] && had_turn_q[j] && !(open_q && last_q == j)) || (any_q && behind));
      end
    end
  end

  p_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & (grant_o - ReqOne)) == '0);
  p_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  p_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i == '0 || grant_o != '0);
  p_grant_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o == '0 || grant_o[grant_idx_o]);
  p_grant_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o == expect_grant);
  p_turn_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_q || len_q < cap[last_q]);

  // Internal state: the cell's pointer, holder and run count agree with the turn model.
  p_int_reset_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    any_q || (prio_mask_q == '1 && holder_q == '0 && run_cnt_q == '0));
  p_int_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(any_q && open_q) || (
      holder_q == last_oh && prio_mask_q == ~(last_oh - ReqOne) &&
      (WEIGHT_W + 1)'(run_cnt_q) == len_q && len_q != '0 && len_q < cap[last_q]));
  p_int_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(any_q && !open_q) || (
      holder_q == '0 && run_cnt_q == '0 && prio_mask_q == ~(last_oh | (last_oh - ReqOne))));
  p_int_open_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_q || !open_q);
  p_int_last_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_q < N);

  // Reachability: a turn of two taken grants, and a requester served after the longest wait.
  c_turn_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open_q && len_q == 2 && taken &&
    grant_idx_o == last_q);
  c_long_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) taken && grant_o[N-1] &&
    SumW'(wait_cnt_q[N-1]) == bound[N-1]);

endmodule

bind vtm_wrr_arb vtm_wrr_arb_fv #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_vtm_wrr_arb_fv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .weight_i   (weight_i),
    .grant_o    (grant_o),
    .grant_idx_o(grant_idx_o),
    .advance_i  (advance_i),
    .prio_mask_q(prio_mask_q),
    .holder_q   (holder_q),
    .run_cnt_q  (run_cnt_q)
);
