// vtm_sync_2ff_fv: formal properties of vtm_sync_2ff, bound into the cell for SymbiYosys
// (vtm_sync_2ff.sby, multiclock on). clk_i, rst_ni and d_i are free inputs, sampled once per
// step of the solver's global clock, so d_i and rst_ni change at any time relative to the clock
// edges. Each property is one expression, checked in every global step. The flops start with
// any value; from the first time rst_ni is low on, edges_q counts the clk_i edges with rst_ni
// high since rst_ni last fell (cleared at once by rst_ni low), up to two, and d_edge_q holds d_i
// as sampled at the last two clk_i edges. From the header: q_o is RESET_VALUE while rst_ni is low
// (asynchronous reset) and until two edges have passed out of reset, and after that d_i as
// sampled two clk_i edges earlier; it changes only at an edge or at the reset. A zero-delay
// model: metastability and the sampling uncertainty of the first flop are not modelled. The
// property on the first flop makes the induction step hold.
module vtm_sync_2ff_fv #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_o,
    // Internal state of the cell
    input logic [WIDTH-1:0] meta_q
);

  logic                  reset_seen_q = 1'b0;  // rst_ni was low since the start
  logic [1:0]            edges_q;
  logic [1:0][WIDTH-1:0] d_edge_q;  // [0]: d_i at the last edge, [1]: at the edge before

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

  always_ff @(posedge clk_i) begin
    d_edge_q <= {d_edge_q[0], d_i};
  end

  always_comb begin
    p_reset_async : assert (rst_ni || q_o == RESET_VALUE);
    p_reset_two_edges : assert (!reset_seen_q || edges_q == 2'd2 || q_o == RESET_VALUE);
    p_two_edges : assert (!reset_seen_q || edges_q != 2'd2 || q_o == d_edge_q[1]);
    p_int_edges : assert (!reset_seen_q || edges_q <= 2'd2);
    p_int_meta :
    assert (!reset_seen_q || meta_q == ((edges_q == 2'd0) ? RESET_VALUE : d_edge_q[0]));
    // Reachability: a value other than the reset value arrives.
    c_arrive : cover (reset_seen_q && edges_q == 2'd2 && q_o != RESET_VALUE);
  end

endmodule

bind vtm_sync_2ff vtm_sync_2ff_fv #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_vtm_sync_2ff_fv (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (d_i),
    .q_o   (q_o),
    .meta_q(meta_q)
);
