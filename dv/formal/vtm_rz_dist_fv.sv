// vtm_rz_dist_fv: formal properties of vtm_rz_dist's lane and reorder credits, bound into the
// unit for SymbiYosys (vtm_rz_dist.sby, k-induction). Each property is one expression.
// Environment: each lane is modelled by its input FIFO occupancy: a vector offered to lane l
// enters it; the lane pops a held vector when a free input says so (not the vector that arrives
// in that cycle), and its credit pulse comes in the cycle after the pop, as vtm_lane sends it;
// the output reorder frees a slot only for a vector it holds. Everything else (tile order,
// QR and replay vectors, kill mask) is free.
// Properties: a lane never receives a vector while its input FIFO is full (never without a
// credit); the lane credits are conserved: credits held + vectors in the distributor's two
// output stages for that lane + vectors in the lane's FIFO + credit pulses on their way equal
// LANE_DEPTH; the reorder credits likewise: credits held + vectors in the output stages +
// vectors sent and not freed equal REORDER_DEPTH; at most one lane is offered a vector per
// cycle.
// Latency: none (checker). Handshakes: observes dist_lane valid, credits and free pulses.
module vtm_rz_dist_fv
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2,
    parameter int unsigned LANE_DEPTH = 2,
    parameter int unsigned REORDER_DEPTH = 4,
    localparam int unsigned LaneCntW = $clog2(LANE_DEPTH + 1),
    localparam int unsigned RobCntW = $clog2(REORDER_DEPTH + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    // Ports of the unit
    input logic [NUM_LANES-1:0]               dist_lane_valid_o,
    input logic [NUM_LANES-1:0]               lane_dist_credit_i,
    input logic                               rob_dist_free_i,
    // Internal state: credit counters and the three output stages
    input logic [NUM_LANES-1:0][LaneCntW-1:0] lane_count,
    input logic [  RobCntW-1:0]               rob_count,
    input logic [NUM_LANES-1:0]               valid_s0_q,
    input logic [NUM_LANES-1:0]               valid_s1_q
);

  localparam int unsigned CntW = 8;

  logic                 init_q = 1'b1;
  logic                 past_ok_q = 1'b0;
  logic [NUM_LANES-1:0] lane_pop;  // the lane pops a held vector
  logic [NUM_LANES-1:0] pop_req;  // free: the lane would pop
  logic [NUM_LANES-1:0] credit_q;  // credit pulse on its way (pop last cycle)
  logic [     CntW-1:0] rob_held_q;  // vectors sent to the lanes, not freed

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    past_ok_q <= rst_ni;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_pop
    (* anyseq *) logic pop;
    assign pop_req[l] = pop;
  end

  // Environment: the lanes' credit pulses and the reorder's free pulses.
  always_comb begin
    if (rst_ni) begin
      assume (lane_dist_credit_i == credit_q);
      assume (!rob_dist_free_i || rob_held_q != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= '0;
      rob_held_q <= '0;
    end else begin
      credit_q   <= lane_pop;
      rob_held_q <= rob_held_q + CntW'(dist_lane_valid_o != '0) - CntW'(rob_dist_free_i);
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    logic [CntW-1:0] occ_q;  // vectors in lane l's input FIFO

    assign lane_pop[l] = pop_req[l] && occ_q != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_q <= '0;
      end else if (dist_lane_valid_o[l] && !lane_pop[l]) begin
        occ_q <= occ_q + 1'b1;
      end else if (!dist_lane_valid_o[l] && lane_pop[l]) begin
        occ_q <= occ_q - 1'b1;
      end
    end

    inv_occ_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) occ_q <= CntW'(LANE_DEPTH));
    p_lane_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dist_lane_valid_o[l] || occ_q < CntW'(LANE_DEPTH));
    p_lane_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      CntW'(lane_count[l]) + CntW'(valid_s0_q[l]) + CntW'(valid_s1_q[l])
      + CntW'(dist_lane_valid_o[l]) + occ_q
      + CntW'(credit_q[l]) == CntW'(LANE_DEPTH));
  end
  inv_rob_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_held_q <= CntW'(REORDER_DEPTH));
  p_rob_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    CntW'(rob_count) + CntW'(valid_s0_q != '0) + CntW'(valid_s1_q != '0)
    + CntW'(dist_lane_valid_o != '0) + rob_held_q == CntW'(REORDER_DEPTH));
  p_one_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dist_lane_valid_o & (dist_lane_valid_o - 1'b1)) == '0
    && (valid_s0_q & (valid_s0_q - 1'b1)) == '0 && (valid_s1_q & (valid_s1_q - 1'b1)) == '0);

  c_both_lanes_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    gen_lane[0].occ_q == CntW'(LANE_DEPTH) && gen_lane[NUM_LANES-1].occ_q == CntW'(LANE_DEPTH));
  c_reorder_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rob_count == '0);

endmodule

bind vtm_rz_dist vtm_rz_dist_fv #(
    .NUM_LANES    (NUM_LANES),
    .LANE_DEPTH   (LANE_DEPTH),
    .REORDER_DEPTH(REORDER_DEPTH)
) u_vtm_rz_dist_fv (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dist_lane_valid_o (dist_lane_valid_o),
    .lane_dist_credit_i(lane_dist_credit_i),
    .rob_dist_free_i   (rob_dist_free_i),
    .lane_count        (lane_count),
    .rob_count         (rob_count),
    .valid_s0_q        (valid_s0_q),
    .valid_s1_q        (valid_s1_q)
);
