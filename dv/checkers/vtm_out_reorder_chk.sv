// vtm_out_reorder_chk: concurrent assertions on vtm_out_reorder, bound into every instance.
// Function: handshake rules on every lane input and on the output; the grant among the lane
//   entries is one-hot or zero, goes to a full entry, is given whenever an entry is full, and an
//   entry waits at most NUM_LANES-1 cycles for it; a lane whose entry is empty is accepted; a
//   lane result is written only into a free slot (the distributor reserved it); the
//   output FIFO never refuses a read-ahead entry; vectors leave in sequence order (the n-th
//   vector out of reset has seq n, modulo 2^SEQ_W, as the distributor numbers them from 0); the
//   next vector in order is read within WaitMax cycles while the write DMA is ready.
module vtm_out_reorder_chk
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned DEPTH = 64
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic          [    NUM_LANES-1:0] lane_rob_valid_i,
    input logic          [    NUM_LANES-1:0] lane_rob_ready_o,
    input vtm_lane_out_t [    NUM_LANES-1:0] lane_rob_data_i,
    input logic                              rob_wr_valid_o,
    input logic                              rob_wr_ready_i,
    input vtm_wr_vec_t                       rob_wr_vec_o,
    input logic                              rob_dist_free_o,
    // Internal: write stage, slot valid bits, read-ahead push and the output FIFO's ready
    input logic                              wr_valid,
    input logic          [$clog2(DEPTH)-1:0] wr_slot,
    input logic          [        DEPTH-1:0] slot_valid,
    input logic                              out_push,
    input logic                              out_in_ready,
    // Internal: the in-order read (head slot and its read)
    input logic          [$clog2(DEPTH)-1:0] head,
    input logic                              rd_go,
    // Internal: the lane entries and the grant among them
    input logic          [    NUM_LANES-1:0] ent_valid,
    input logic          [    NUM_LANES-1:0] ent_grant
);

  // Cycles the head slot may hold a vector unread while the write DMA is ready (the same bound
  // as p_head_progress of dv/formal/vtm_out_reorder_fv.sv).
  localparam int unsigned WaitMax = 3;

  logic [2:0] head_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else if (slot_valid[head] && !rd_go && rob_wr_ready_i) begin
      head_wait_q <= head_wait_q + 1'b1;
    end else begin
      head_wait_q <= '0;
    end
  end

  logic [SEQ_W-1:0] out_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_seq_q <= '0;
    end else if (rob_wr_valid_o && rob_wr_ready_i) begin
      out_seq_q <= out_seq_q + 1'b1;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_hs
    vtm_hs_chk #(
        .WIDTH($bits(vtm_lane_out_t))
    ) u_lane_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_rob_valid_i[l]),
        .ready_i(lane_rob_ready_o[l]),
        .data_i (lane_rob_data_i[l])
    );
  end

  vtm_hs_chk #(
      .WIDTH($bits(vtm_wr_vec_t))
  ) u_out_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rob_wr_valid_o),
      .ready_i(rob_wr_ready_i),
      .data_i (rob_wr_vec_o)
  );

  // Cycles each full entry has waited for its grant.
  logic [NUM_LANES-1:0][3:0] ent_wait_q;

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_ent_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ent_wait_q[l] <= '0;
      end else if (ent_valid[l] && !ent_grant[l]) begin
        ent_wait_q[l] <= ent_wait_q[l] + 1'b1;
      end else begin
        ent_wait_q[l] <= '0;
      end
    end

    a_ent_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ent_wait_q[l]) < NUM_LANES)
    else $error("%m: lane %0d's entry waits NUM_LANES cycles for its grant", l);

    a_empty_accepts :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ent_valid[l] |-> lane_rob_ready_o[l])
    else $error("%m: lane %0d not accepted with its entry empty", l);
  end

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ent_grant))
  else $error("%m: more than one lane entry granted");

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ent_grant & ~ent_valid) == '0)
  else $error("%m: grant to an empty lane entry");

  a_grant_some :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ent_valid != '0) |-> (ent_grant != '0))
  else $error("%m: no lane entry granted while entries are full");

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> !slot_valid[wr_slot])
  else $error("%m: lane result written into an occupied slot (slot not reserved)");

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready)
  else $error("%m: read-ahead entry refused by the output FIFO");

  a_out_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_wr_valid_o |->
      (rob_wr_vec_o.tag.seq == out_seq_q))
  else $error("%m: vector released out of sequence order");

  a_head_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_wait_q < 3'(WaitMax))
  else $error("%m: next vector in order not read with the write DMA ready");

  a_free_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rob_dist_free_o))
  else $error("%m: free pulse is X");

endmodule
