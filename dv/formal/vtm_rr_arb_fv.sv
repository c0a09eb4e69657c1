// vtm_rr_arb_fv: formal properties of vtm_rr_arb, bound into the cell for SymbiYosys
// (vtm_rr_arb.sby). Each property is one expression; the interface properties are the ones
// vtm_rr_arb_chk checks as concurrent SVA in simulation. The bound on waiting needs, for the
// induction step, the shape of the priority mask (all bits from the pointer up) and the
// invariant wait + distance(pointer, requester) <= N-1: every taken grant to another requester
// moves the pointer at least one place closer.
module vtm_rr_arb_fv #(
    parameter int unsigned N = 4,
    localparam int IdxW = (N > 1) ? $clog2(N) : 1,
    localparam int WaitW = $clog2(N + 1)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic [   N-1:0] grant_o,
    input logic [IdxW-1:0] grant_idx_o,
    input logic            advance_i,
    // Internal state of the cell
    input logic [   N-1:0] prio_mask_q
);

  localparam logic [N-1:0] ReqOne = 1;

  logic                           init_q = 1'b1;
  logic                           taken;
  logic        [N-1:0][WaitW-1:0] wait_cnt_q;
  logic        [N-1:0]            mask_low;
  int unsigned                    ptr;

  assign taken = advance_i && (grant_o != '0);

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Pointer: lowest set bit of the mask; an empty mask means requester 0 first.
  always_comb begin
    mask_low = prio_mask_q & (~prio_mask_q + ReqOne);
    ptr = 0;
    for (int unsigned i = 0; i < N; i++) begin
      if (mask_low[i]) begin
        ptr = i;
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_wait
    int unsigned ptr_dist;
    assign ptr_dist = (i >= ptr) ? i - ptr : i + N - ptr;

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
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_cnt_q[i] <= N - 1);
    p_int_wait_dist :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !req_i[i] || (int'(wait_cnt_q[i]) + ptr_dist <= N - 1));
  end

  p_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & (grant_o - ReqOne)) == '0);
  p_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  p_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i == '0 || grant_o != '0);
  p_grant_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o == '0 || grant_o[grant_idx_o]);
  p_int_mask_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prio_mask_q == '0 || prio_mask_q == ~(mask_low - ReqOne));

endmodule

bind vtm_rr_arb vtm_rr_arb_fv #(
    .N(N)
) u_vtm_rr_arb_fv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .grant_o    (grant_o),
    .grant_idx_o(grant_idx_o),
    .advance_i  (advance_i),
    .prio_mask_q(prio_mask_q)
);
