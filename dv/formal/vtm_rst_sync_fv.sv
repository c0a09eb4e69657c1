// vtm_rst_sync_fv: formal properties of vtm_rst_sync, bound into the cell for SymbiYosys
// (vtm_rst_sync.sby, multiclock on). clk_i, rst_ni and test_mode_i are free inputs, sampled
// once per step of the solver's global clock, so rst_ni changes at any time relative to the
// clock edges. Each property is one expression, checked in every global step (not only at
// clock edges). The flops start with any value; from the first time rst_ni is low on, edges_q
// counts the clk_i edges seen with rst_ni high since rst_ni last fell (cleared at once by
// rst_ni low), up to two. From the header: outside test mode rst_no is high
// exactly when rst_ni has been high for two clk_i edges, so it falls as soon as rst_ni falls
// (with no clock edge) and rises only on the second edge after rst_ni rose; in test mode
// rst_no follows rst_ni. The property on the two flops makes the induction step hold.
module vtm_rst_sync_fv (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic rst_no,
    // Internal state of the cell
    input logic [1:0] rst_sync_q
);

  logic       reset_seen_q = 1'b0;  // rst_ni was low since the start (the cell's state is known)
  logic [1:0] edges_q;

  // Set by rst_ni low, held after (an explicit hold: with the set alone, read_slang drove the
  // flag with its initial value).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= reset_seen_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= 2'd0;
    end else if (edges_q != 2'd2) begin
      edges_q <= edges_q + 2'd1;
    end
  end

  always_comb begin
    p_assert_async : assert (test_mode_i || rst_ni || !rst_no);
    p_release_two_edges : assert (test_mode_i || !reset_seen_q || rst_no == (edges_q == 2'd2));
    p_bypass : assert (!test_mode_i || rst_no == rst_ni);
    p_int_edges : assert (!reset_seen_q || edges_q <= 2'd2);
    p_int_stages : assert (!reset_seen_q || rst_sync_q == {edges_q == 2'd2, edges_q != 2'd0});
    // Reachability: a release after two edges outside test mode.
    c_release : cover (reset_seen_q && !test_mode_i && rst_no);
  end

endmodule

bind vtm_rst_sync vtm_rst_sync_fv u_vtm_rst_sync_fv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_no),
    .rst_sync_q (rst_sync_q)
);
