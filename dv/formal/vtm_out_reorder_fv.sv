// vtm_out_reorder_fv: formal properties of vtm_out_reorder, bound into the unit for SymbiYosys
// (vtm_out_reorder.sby, k-induction). Each property is one expression.
// Environment (assumptions): the distributor's rule that a lane delivers only a sequence number
// whose slot it reserved: a lane offers a sequence number s with 0 <= s - F < DEPTH (16-bit
// wrap), F the count of rob_dist_free_o pulses, whose slot holds no accepted vector; two lanes
// never offer the same number; a lane holds valid and data until ready. The data: killed flag,
// context and LLR byte 0 are a fixed function of the sequence number (data_ok); the other LLR
// bytes, the counters and the other tag fields are 0. The unit moves every data bit the same way
// and no logic reads them, so a vector that leaves with data_ok and its own sequence number has
// left whole.
// Properties: vectors leave strictly in sequence order (the n-th vector out carries number n)
// with their data (a killed vector retires like any other and keeps its flag for the write DMA,
// which writes nothing for it); a freed slot held an accepted vector; with the write DMA ready,
// the next vector in order is read within a bound; a lane whose entry is empty is accepted; the
// grant among the lane entries is one-hot, goes to a full entry, and some entry is granted
// whenever one is full. The inv_* properties are the invariants
// that make the induction go through (where each accepted vector is: lane entry, write stage,
// RAM slot, RAM read register, output queue), over the unit's internal state.
// Latency: none (checker). Handshakes: observes the lane and write DMA valid/ready.
module vtm_out_reorder_fv
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned SlotW = $clog2(DEPTH),
    localparam int unsigned OutDepth = 3,
    localparam int unsigned BufDepth = OutDepth - 1,
    localparam int unsigned OutCntW = $clog2(OutDepth + 1),
    localparam int unsigned BufCntW = $clog2(BufDepth + 1),
    localparam int unsigned BufPtrW = $clog2(BufDepth)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // Ports of the unit
    input logic          [NUM_LANES-1:0] lane_rob_valid_i,
    input logic          [NUM_LANES-1:0] lane_rob_ready_o,
    input vtm_lane_out_t [NUM_LANES-1:0] lane_rob_data_i,
    input logic                          rob_wr_valid_o,
    input logic                          rob_wr_ready_i,
    input vtm_wr_vec_t                   rob_wr_vec_o,
    input logic                          rob_dist_free_o,
    // Internal state: lane entries and their grant, write stage, slot valid bits, in-order read
    input logic          [NUM_LANES-1:0] ent_valid_q,
    input vtm_wr_vec_t   [NUM_LANES-1:0] ent_q,
    input logic          [NUM_LANES-1:0] arb_grant,
    input logic                          wr_valid_q,
    input logic          [    SlotW-1:0] wr_slot_q,
    input vtm_wr_vec_t                   wr_vec_q,
    input logic          [    DEPTH-1:0] slot_valid_q,
    input logic          [    SlotW-1:0] head_q,
    input logic                          rd_inflight_q,
    input logic                          rd_go,
    input logic                          free_q,
    // RAM and output queue
    input vtm_wr_vec_t                   ram_mem_q       [   DEPTH],
    input vtm_wr_vec_t                   ram_rdata_q,
    input logic                          oq_head_valid_q,
    input vtm_wr_vec_t                   oq_head_data_q,
    input logic          [  OutCntW-1:0] oq_count_q,
    input logic          [  BufCntW-1:0] oq_buf_count_q,
    input logic          [  BufPtrW-1:0] oq_buf_rd_ptr_q,
    input logic          [  BufPtrW-1:0] oq_buf_wr_ptr_q,
    input vtm_wr_vec_t                   oq_buf_mem_q    [BufDepth]
);

  localparam int unsigned WaitMax = 3;  // cycles the head slot may wait, output ready

  // The data that the environment ties to a sequence number.
  function automatic logic data_ok(vtm_wr_vec_t v);
    return (v.llr[0] == (v.tag.seq[LLR_W-1:0] ^ 8'hA5)) && (v.tag.killed == (v.tag.seq[0] ^ v.tag.seq[2]))
        && (v.tag.ctx == v.tag.seq[CTX_W+1:2]);
  endfunction

  function automatic logic lane_ok(vtm_lane_out_t v);
    vtm_wr_vec_t w;
    w.tag = v.tag;
    w.llr = v.llr;
    return data_ok(w);
  endfunction

  logic                 init_q = 1'b1;
  logic                 past_ok_q = 1'b0;
  logic [    SEQ_W-1:0] free_cnt_q;  // rob_dist_free_o pulses: the distributor's F
  logic [    SEQ_W-1:0] ret_cnt_q;  // vectors that left
  logic [    SEQ_W-1:0] rd_cnt;  // RAM reads issued: F plus the pulse on its way
  logic [    DEPTH-1:0] acc_q;  // slot holds an accepted vector, not yet freed
  logic [NUM_LANES-1:0] take;
  logic [    DEPTH-1:0] acc_set;
  logic                 pop;
  logic [          2:0] wait_q;
  logic [    SlotW-1:0] free_slot;

  assign take = lane_rob_valid_i & lane_rob_ready_o;
  assign pop = rob_wr_valid_o & rob_wr_ready_i;
  assign free_slot = free_cnt_q[SlotW-1:0];
  assign rd_cnt = free_cnt_q + SEQ_W'(free_q);

  // Sequence number that slot i holds while it holds one: the one in [rd_cnt, rd_cnt + DEPTH)
  // with low bits i.
  function automatic logic [SEQ_W-1:0] slot_seq(logic [SEQ_W-1:0] base, logic [SlotW-1:0] i);
    logic [SlotW-1:0] off;
    off = i - base[SlotW-1:0];
    return base + SEQ_W'(off);
  endfunction

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    past_ok_q <= rst_ni;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Environment.
  always_comb begin
    acc_set = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (take[l]) begin
        acc_set[lane_rob_data_i[l].tag.seq[SlotW-1:0]] = 1'b1;
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_env
    logic [SEQ_W-1:0] ahead;
    assign ahead = lane_rob_data_i[l].tag.seq - free_cnt_q;
    always_comb begin
      if (rst_ni && lane_rob_valid_i[l]) begin
        assume (ahead < SEQ_W'(DEPTH));
        assume (!acc_q[lane_rob_data_i[l].tag.seq[SlotW-1:0]]);
        assume (lane_ok(lane_rob_data_i[l]));
        assume (lane_rob_data_i[l].llr[LLR_PER_VEC_MAX-1:1] == '0);
        assume (lane_rob_data_i[l].dp_used == '0);
        assume (lane_rob_data_i[l].relaxed_fills == '0);
        assume (lane_rob_data_i[l].tag.ring == '0);
        assume (lane_rob_data_i[l].tag.vec_index == '0);
        assume (lane_rob_data_i[l].tag.llr_addr == '0);
        assume (lane_rob_data_i[l].tag.llr_bytes == '0);
        assume (lane_rob_data_i[l].tag.job_last == 1'b0);
        assume (lane_rob_data_i[l].tag.capture == 1'b0);
      end
    end
    always_ff @(posedge clk_i) begin
      if (rst_ni && past_ok_q && $past(rst_ni && lane_rob_valid_i[l] && !lane_rob_ready_o[l])) begin
        assume (lane_rob_valid_i[l]);
        assume (lane_rob_data_i[l] == $past(lane_rob_data_i[l]));
      end
    end
    for (genvar m = l + 1; m < NUM_LANES; m++) begin : gen_pair
      always_comb begin
        if (rst_ni && lane_rob_valid_i[l] && lane_rob_valid_i[m]) begin
          assume (lane_rob_data_i[l].tag.seq != lane_rob_data_i[m].tag.seq);
        end
      end
    end
  end

  // Reference state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cnt_q <= '0;
      ret_cnt_q  <= '0;
      acc_q      <= '0;
      wait_q     <= '0;
    end else begin
      acc_q <= (acc_q | acc_set) & ~(rob_dist_free_o ? (DEPTH'(1) << free_slot) : '0);
      if (rob_dist_free_o) begin
        free_cnt_q <= free_cnt_q + 1'b1;
      end
      if (pop) begin
        ret_cnt_q <= ret_cnt_q + 1'b1;
      end
      if (slot_valid_q[head_q] && !rd_go && rob_wr_ready_i) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  // Properties of the ports.
  p_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rob_wr_valid_o || rob_wr_vec_o.tag.seq == ret_cnt_q);
  p_out_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rob_wr_valid_o || data_ok(rob_wr_vec_o));
  p_free_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rob_dist_free_o || acc_q[free_slot]);
  p_head_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < 3'(WaitMax));
  p_grant_is_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (arb_grant & ~ent_valid_q) == '0 && (arb_grant & (arb_grant - 1'b1)) == '0);
  p_grant_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ent_valid_q == '0 || arb_grant != '0);
  p_empty_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (~ent_valid_q & ~lane_rob_ready_o) == '0);

  // Invariants: where each accepted vector is.
  inv_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_q == rd_cnt[SlotW-1:0]);
  inv_free_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == rd_inflight_q);
  inv_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_cnt - ret_cnt_q == SEQ_W'(oq_count_q) + SEQ_W'(rd_inflight_q));
  inv_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(oq_count_q) + 32'(rd_inflight_q) <= OutDepth);
  inv_queue_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    oq_count_q == OutCntW'(oq_head_valid_q) + OutCntW'(oq_buf_count_q)
    && 32'(oq_buf_count_q) <= BufDepth && (oq_buf_count_q == '0 || oq_head_valid_q)
    && oq_buf_wr_ptr_q == BufPtrW'(oq_buf_rd_ptr_q + BufPtrW'(oq_buf_count_q)));
  inv_wr_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !wr_valid_q || (wr_vec_q.tag.seq == slot_seq(
      free_cnt_q, wr_slot_q
  ) && data_ok(
      wr_vec_q
  ) && wr_vec_q.tag.seq[SlotW-1:0] == wr_slot_q && !slot_valid_q[wr_slot_q] &&
      !(free_q && wr_slot_q == free_slot) && acc_q[wr_slot_q]));
  inv_rd_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rd_inflight_q || (ram_rdata_q.tag.seq == rd_cnt - 1'b1 && data_ok(
      ram_rdata_q
  )));
  inv_queue_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !oq_head_valid_q || (oq_head_data_q.tag.seq == ret_cnt_q && data_ok(
      oq_head_data_q
  )));
  for (genvar k = 0; k < BufDepth; k++) begin : gen_inv_buf
    logic [BufPtrW-1:0] ptr;
    assign ptr = BufPtrW'(oq_buf_rd_ptr_q + BufPtrW'(k));
    inv_queue_buf :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(BufCntW'(k) < oq_buf_count_q)
      || (oq_buf_mem_q[ptr].tag.seq == ret_cnt_q + SEQ_W'(k + 1) && data_ok(
        oq_buf_mem_q[ptr]
    )));
  end
  // Slots held by the lane entries.
  logic [DEPTH-1:0] ent_hold;
  always_comb begin
    ent_hold = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (ent_valid_q[l]) begin
        ent_hold[ent_q[l].tag.seq[SlotW-1:0]] = 1'b1;
      end
    end
  end
  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_inv_ent
    logic [SlotW-1:0] eslot;
    assign eslot = ent_q[l].tag.seq[SlotW-1:0];
    inv_ent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ent_valid_q[l] || (ent_q[l].tag.seq == slot_seq(
        free_cnt_q, eslot
    ) && data_ok(
        ent_q[l]
    ) && acc_q[eslot] && !slot_valid_q[eslot] && !(wr_valid_q && wr_slot_q == eslot) &&
        !(free_q && eslot == free_slot)));
    for (genvar m = l + 1; m < NUM_LANES; m++) begin : gen_inv_pair
      inv_ent_pair :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(ent_valid_q[l] && ent_valid_q[m] && eslot == ent_q[m].tag.seq[SlotW-1:0]));
    end
  end
  for (genvar i = 0; i < DEPTH; i++) begin : gen_inv_slot
    inv_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !slot_valid_q[i]
      || (ram_mem_q[i].tag.seq == slot_seq(
        rd_cnt, SlotW'(i)
    ) && data_ok(
        ram_mem_q[i]
    ) && acc_q[i] && !(free_q && SlotW'(i) == free_slot)));
    inv_acc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !acc_q[i] || slot_valid_q[i] || (wr_valid_q && wr_slot_q == SlotW'(i))
      || (free_q && SlotW'(i) == free_slot) || ent_hold[i]);
  end

  c_two_out_in_a_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop && past_ok_q && $past(pop));
  c_out_of_order_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    take[0] && lane_rob_data_i[0].tag.seq != free_cnt_q && acc_q == '0);
  c_killed_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop && rob_wr_vec_o.tag.killed);

endmodule

bind vtm_out_reorder vtm_out_reorder_fv #(
    .NUM_LANES(NUM_LANES),
    .DEPTH    (DEPTH)
) u_vtm_out_reorder_fv (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .lane_rob_valid_i(lane_rob_valid_i),
    .lane_rob_ready_o(lane_rob_ready_o),
    .lane_rob_data_i (lane_rob_data_i),
    .rob_wr_valid_o  (rob_wr_valid_o),
    .rob_wr_ready_i  (rob_wr_ready_i),
    .rob_wr_vec_o    (rob_wr_vec_o),
    .rob_dist_free_o (rob_dist_free_o),
    .ent_valid_q     (ent_valid_q),
    .ent_q           (ent_q),
    .arb_grant       (arb_grant),
    .wr_valid_q      (wr_valid_q),
    .wr_slot_q       (wr_slot_q),
    .wr_vec_q        (wr_vec_q),
    .slot_valid_q    (slot_valid_q),
    .head_q          (head_q),
    .rd_inflight_q   (rd_inflight_q),
    .rd_go           (rd_go),
    .free_q          (free_q),
    .ram_mem_q       (u_ram.u_ram.mem_q),
    .ram_rdata_q     (u_ram.u_ram.rdata_q),
    .oq_head_valid_q (u_out_fifo.head_valid_q),
    .oq_head_data_q  (u_out_fifo.head_data_q),
    .oq_count_q      (u_out_fifo.count_q),
    .oq_buf_count_q  (u_out_fifo.buf_count_q),
    .oq_buf_rd_ptr_q (u_out_fifo.buf_rd_ptr_q),
    .oq_buf_wr_ptr_q (u_out_fifo.buf_wr_ptr_q),
    .oq_buf_mem_q    (u_out_fifo.buf_mem_q)
);
