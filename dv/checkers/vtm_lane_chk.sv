// vtm_lane_chk: concurrent assertions on vtm_lane, bound into every instance
//   (dv/checkers/vtm_lane_bind.sv).
// Function: the distributor never sends into a full input FIFO (credits); lane_dist_credit_o
//   pulses once per popped FIFO entry, in the cycle after the pop, and the credits held by the
//   distributor never exceed IN_DEPTH; the output follows the valid/ready rules; every accepted
//   vector leaves exactly once, in arrival order (tag.seq against a shadow queue), with its tag
//   unchanged except killed: set when it was set at the input, and set only if it was set at the
//   input or the kill mask bit of its context was seen set while the vector was in the lane.
module vtm_lane_chk
  import vtm_pkg::*;
#(
    parameter int unsigned IN_DEPTH = 2
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic          clk_i,
    input logic          rst_ni,
    input logic          dist_lane_valid_i,
    input vtm_lane_in_t  dist_lane_data_i,
    input logic          lane_dist_credit_o,
    input vtm_ctx_mask_t kill_mask_i,
    input logic          lane_rob_valid_o,
    input logic          lane_rob_ready_i,
    input vtm_lane_out_t lane_rob_data_o,
    input logic          in_ready,
    input logic          fifo_pop
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned CW = $clog2(IN_DEPTH + 2);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dist_lane_valid_i |-> in_ready)
  else $error("%m: vector sent into a full input FIFO (credit error)");

  a_credit_per_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> lane_dist_credit_o == $past(
      fifo_pop
  ))
  else $error("%m: credit pulse does not follow the FIFO pop");

  // Entries the distributor has sent and not yet got back as credits.
  logic [CW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CW'(dist_lane_valid_i) - CW'(lane_dist_credit_o);
    end
  end

  a_credit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= CW'(IN_DEPTH))
  else $error("%m: %0d vectors sent without a credit back, IN_DEPTH %0d", held_q, IN_DEPTH);

  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_out_t))
  ) u_out_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lane_rob_valid_o),
      .ready_i(lane_rob_ready_i),
      .data_i (lane_rob_data_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Shadow queue of the vectors in the lane: tag and whether the kill bit was seen.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    vtm_vec_tag_t tag;
    logic         kill_seen;
  } shadow_t;

  shadow_t shadow_q [$];
  shadow_t head;
  logic    have_head;
  logic    tag_ok;
  logic    kill_ok;

  // The queue is a checker variable: updated with blocking operations, in order (kill bits of
  // the vectors present, the output, then the new input).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.delete();
    end else begin
      for (int i = 0; i < shadow_q.size(); i++) begin
        if (kill_mask_i[shadow_q[i].tag.ctx]) begin
          shadow_q[i].kill_seen = 1'b1;
        end
      end
      if (lane_rob_valid_o && lane_rob_ready_i && (shadow_q.size() != 0)) begin
        void'(shadow_q.pop_front());
      end
      if (dist_lane_valid_i) begin
        shadow_q.push_back('{tag: dist_lane_data_i.tag, kill_seen: 1'b0});
      end
    end
  end

  always_comb begin
    vtm_vec_tag_t out_tag;
    vtm_vec_tag_t in_tag;
    have_head = (shadow_q.size() != 0);
    head = have_head ? shadow_q[0] : '0;
    out_tag = lane_rob_data_o.tag;
    in_tag = head.tag;
    out_tag.killed = 1'b0;
    in_tag.killed = 1'b0;
    tag_ok = (out_tag == in_tag);
    kill_ok = lane_rob_data_o.tag.killed ? (head.tag.killed | head.kill_seen
                                            | kill_mask_i[head.tag.ctx]) : ~head.tag.killed;
  end

  a_out_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_rob_valid_o |-> have_head)
  else $error("%m: output without a vector in the lane");

  a_out_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_rob_valid_o |-> tag_ok)
  else
    $error(
        "%m: output tag (seq %0d) is not that of the oldest vector (seq %0d)",
        lane_rob_data_o.tag.seq,
        head.tag.seq
    );

  a_out_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_rob_valid_o |-> kill_ok)
  else
    $error(
        "%m: killed flag %0d of seq %0d does not follow the kill mask",
        lane_rob_data_o.tag.killed,
        lane_rob_data_o.tag.seq
    );

endmodule
