// vtm_cdc_handshake_fv: formal properties of vtm_cdc_handshake, bound into the cell for
// SymbiYosys (vtm_cdc_handshake.sby, multiclock on). Both clocks are free inputs, sampled once per
// step of the solver's global clock, so they run at any ratio and phase (also with edges in the
// same step); src_valid_i and src_data_i are free in every step. Both resets are low in the first
// step and, as the cell's header requires, one is asserted only while the other is low too; each
// is released on its own. Each property is one expression, checked in every global step.
// The transfers are counted: sent_q (source domain) counts takes, rcv_q (destination domain) the
// destination cycles with dst_valid_o. Of the sent_q - rcv_q transfers taken and not counted as
// received, dst_valid_o shows the oldest; "undelivered" counts the others. The two payloads
// taken last are kept (a take while the previous pulse is still up makes two outstanding).
// Bounded liveness counts clock edges, not time: a take is shown on dst_valid_o by the third
// dst_clk_i edge after it, and src_ready_o is high again by the third src_clk_i edge after the
// delivery (the header: about three cycles each; two flops and up to one cycle of sampling).
// The properties on internal state (the toggle chain through both synchronisers) make the
// induction step hold.
module vtm_cdc_handshake_fv #(
    parameter int unsigned WIDTH = 8
) (
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic [WIDTH-1:0] src_data_i,
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             dst_valid_o,
    input logic [WIDTH-1:0] dst_data_o,
    // Internal state of the cell
    input logic             src_req_q,
    input logic [WIDTH-1:0] src_data_q,
    input logic             req_meta_q,
    input logic             dst_req_sync,
    input logic             dst_ack_q,
    input logic             ack_meta_q,
    input logic             src_ack_sync
);

  localparam int unsigned ReqEdges = 3;
  localparam int unsigned AckEdges = 3;

  logic             first_q;
  logic             src_rst_past_q;
  logic             dst_rst_past_q;
  logic             src_take;
  logic [      1:0] sent_q;
  logic [      1:0] rcv_q;
  logic [      1:0] outstanding;
  logic [      1:0] undelivered;
  logic [WIDTH-1:0] data_last_q;
  logic [WIDTH-1:0] data_prev_q;
  logic [      1:0] req_wait_q;  // dst_clk_i edges seen while take req_tag_q was undelivered
  logic [      1:0] req_tag_q;
  logic [      1:0] req_edges;
  logic [      1:0] ack_wait_q;  // src_clk_i edges seen while delivered and not ready
  logic             ack_waiting;

  vtm_cdc_handshake_gclk u_gclk (
      .src_rst_ni    (src_rst_ni),
      .dst_rst_ni    (dst_rst_ni),
      .first_q       (first_q),
      .src_rst_past_q(src_rst_past_q),
      .dst_rst_past_q(dst_rst_past_q)
  );

  // Environment: the resets.
  always_comb begin
    if (first_q) begin
      assume (!src_rst_ni && !dst_rst_ni);
    end
    if (src_rst_past_q && !src_rst_ni) begin
      assume (!dst_rst_ni);
    end
    if (dst_rst_past_q && !dst_rst_ni) begin
      assume (!src_rst_ni);
    end
  end

  assign src_take    = src_valid_i & src_ready_o;
  assign outstanding = sent_q - rcv_q;
  assign undelivered = outstanding - 2'(dst_valid_o);
  assign req_edges   = (req_tag_q == sent_q) ? req_wait_q : 2'd0;
  assign ack_waiting = (undelivered == 2'd0) && !src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      sent_q      <= 2'd0;
      data_last_q <= '0;
      data_prev_q <= '0;
      ack_wait_q  <= 2'd0;
    end else begin
      if (src_take) begin
        sent_q      <= sent_q + 2'd1;
        data_last_q <= src_data_i;
        data_prev_q <= data_last_q;
      end
      if (!ack_waiting) begin
        ack_wait_q <= 2'd0;
      end else if (ack_wait_q != 2'd3) begin
        ack_wait_q <= ack_wait_q + 2'd1;
      end
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      rcv_q      <= 2'd0;
      req_wait_q <= 2'd0;
      req_tag_q  <= 2'd0;
    end else begin
      if (dst_valid_o) begin
        rcv_q <= rcv_q + 2'd1;
      end
      if (undelivered != 2'd0) begin
        req_tag_q <= sent_q;
        if (req_tag_q != sent_q) begin
          req_wait_q <= 2'd1;
        end else if (req_wait_q != 2'd3) begin
          req_wait_q <= req_wait_q + 2'd1;
        end
      end
    end
  end

  always_comb begin
    // No delivery without a take: the pulse shows a taken transfer not yet counted as received.
    p_rx_after_tx : assert (!dst_valid_o || outstanding != 2'd0);
    // One transfer in flight: at most one taken transfer is neither received nor on dst_valid_o.
    p_one_in_flight : assert (undelivered <= 2'd1);
    // The source is busy from a take until that transfer has been delivered.
    p_src_busy : assert (!src_ready_o || undelivered == 2'd0);
    // The delivered payload is the one taken, unchanged, in take order.
    p_rx_data :
    assert (!dst_valid_o || dst_data_o == ((outstanding == 2'd1) ? data_last_q : data_prev_q));
    // Bounded liveness, in edges of the receiving clock.
    p_req_bound : assert (undelivered == 2'd0 || req_edges < 2'(ReqEdges));
    p_ack_bound : assert (!ack_waiting || ack_wait_q < 2'(AckEdges));

    // Internal state: the toggle runs src_req_q, req_meta_q, dst_req_sync, dst_ack_q, ack_meta_q,
    // src_ack_sync, with at most one place where two neighbours differ.
    p_int_chain :
    assert (int'(src_req_q ^ req_meta_q) + int'(req_meta_q ^ dst_req_sync) +
            int'(dst_req_sync ^ dst_ack_q) + int'(dst_ack_q ^ ack_meta_q) +
            int'(ack_meta_q ^ src_ack_sync) <= 1);
    p_int_undelivered : assert (undelivered == 2'(src_req_q != dst_ack_q));
    p_int_pulse : assert (!dst_valid_o || (req_meta_q == dst_ack_q && dst_req_sync == dst_ack_q));
    p_int_payload : assert (src_req_q == dst_ack_q || src_data_q == data_last_q);
    p_int_req_wait :
    assert (src_req_q == dst_ack_q ||
            req_edges == 2'(req_meta_q == src_req_q) + 2'(dst_req_sync == src_req_q));
    p_int_req_tag : assert (src_req_q != dst_ack_q || req_tag_q == sent_q);
    // A domain in reset: its state is the reset state, and the other domain's synchroniser
    // flops and toggle too (the resets are asserted together, nothing moved since).
    p_int_src_rst :
    assert (src_rst_ni || {src_req_q, req_meta_q, dst_req_sync, dst_ack_q, ack_meta_q, src_ack_sync,
                           dst_valid_o, sent_q, rcv_q} == '0);
    p_int_dst_rst :
    assert (dst_rst_ni || {req_meta_q, dst_req_sync, dst_ack_q, ack_meta_q, src_ack_sync,
                           dst_valid_o, rcv_q} == '0);
    p_int_ack_zero : assert (src_req_q == dst_ack_q || ack_wait_q == 2'd0);
    p_int_ack_wait : assert (!ack_waiting || ack_wait_q == 2'(ack_meta_q == src_req_q));

    // Reachability: two transfers complete and the source ready again; a take while the
    // previous pulse is still up.
    c_two_done : cover (rcv_q == 2'd2 && src_ready_o && !dst_valid_o);
    c_overlap : cover (outstanding == 2'd2);
  end

endmodule

bind vtm_cdc_handshake vtm_cdc_handshake_fv #(
    .WIDTH(WIDTH)
) u_vtm_cdc_handshake_fv (
    .src_clk_i   (src_clk_i),
    .src_rst_ni  (src_rst_ni),
    .src_valid_i (src_valid_i),
    .src_ready_o (src_ready_o),
    .src_data_i  (src_data_i),
    .dst_clk_i   (dst_clk_i),
    .dst_rst_ni  (dst_rst_ni),
    .dst_valid_o (dst_valid_o),
    .dst_data_o  (dst_data_o),
    .src_req_q   (src_req_q),
    .src_data_q  (src_data_q),
    .req_meta_q  (u_req_sync.meta_q),
    .dst_req_sync(dst_req_sync),
    .dst_ack_q   (dst_ack_q),
    .ack_meta_q  (u_ack_sync.meta_q),
    .src_ack_sync(src_ack_sync)
);
