// vtm_out_reorder: output reorder buffer between the detection lanes and the write DMA.
// Function: DEPTH slots in a vtm_ram_1r1w, indexed by the low bits of tag.seq, with a valid flop
//   per slot. Each lane hands its result to an entry register of its own (tag and LLRs), so a
//   lane's ready depends only on flops (its entry and the grant among the entries), never on
//   another lane's valid in the same cycle. A round-robin arbiter over the full entries drives
//   the single write port: the distributor sends at most one vector per cycle, so the lanes
//   deliver at most one per cycle on average (an entry waits at most NUM_LANES-1 cycles for its
//   grant). Every slot was reserved by the distributor before the vector was sent, so an entry
//   never waits for space. The slot of the next sequence number is read as soon as its valid bit
//   is set, and vectors leave strictly in sequence order; each read frees its slot with one
//   rob_dist_free_o pulse.
// Latency: lane handshake to entry 1 cycle, grant to RAM write 1 cycle, valid bit 1 cycle later,
//   RAM read 1 cycle, output FIFO 1 cycle: a vector that is next in order and finds no other
//   entry full leaves 5 cycles after its lane handshake.
// Throughput: one vector in per cycle and lane while its entry is granted; one out per cycle.
// Handshakes: lane_rob valid/ready per lane (ready: entry empty or granted in this cycle);
//   rob_wr valid/ready from a FIFO with registered outputs; rob_dist_free_o single-cycle pulse.
module vtm_out_reorder
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned DEPTH = 64
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Results from the lanes, any sequence order
    input  logic          [NUM_LANES-1:0] lane_rob_valid_i,
    output logic          [NUM_LANES-1:0] lane_rob_ready_o,
    input  vtm_lane_out_t [NUM_LANES-1:0] lane_rob_data_i,
    // Vectors to the write DMA, in sequence order
    output logic                          rob_wr_valid_o,
    input  logic                          rob_wr_ready_i,
    output vtm_wr_vec_t                   rob_wr_vec_o,
    // One slot freed: pulse per released vector, to the distributor
    output logic                          rob_dist_free_o
);

  localparam int unsigned SlotW = unsigned'($clog2(DEPTH));
  localparam int unsigned LaneIdxW = (NUM_LANES > 1) ? unsigned'($clog2(NUM_LANES)) : 1;
  // Output queue: covers the read in the RAM, the push and the head, so a slot is read every
  // cycle while the write DMA takes every cycle (credit = entries + read in flight < depth).
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCntW = unsigned'($clog2(OutDepth + 1));
  localparam logic [SlotW-1:0] SlotOne = 1;

  if ((NUM_LANES < 1) || (NUM_LANES > LANES_LIMIT)) begin : gen_lanes_check
    $error("vtm_out_reorder: NUM_LANES must be 1..LANES_LIMIT");
  end
  if ((DEPTH < 2) || (DEPTH > REORDER_LIMIT) || ((DEPTH & (DEPTH - 1)) != 0)) begin
    : gen_depth_check
    $error("vtm_out_reorder: DEPTH must be a power of two, 2..REORDER_LIMIT");
  end

  // Lane entries, arbitration and write stage.
  logic        [NUM_LANES-1:0] ent_valid_q;
  vtm_wr_vec_t [NUM_LANES-1:0] ent_q;
  logic        [NUM_LANES-1:0] ent_load;
  logic        [NUM_LANES-1:0] arb_grant;
  logic        [ LaneIdxW-1:0] arb_grant_idx;
  logic                        arb_take;
  vtm_wr_vec_t                 arb_data;
  logic                        wr_valid_q;
  logic        [    SlotW-1:0] wr_slot_q;
  vtm_wr_vec_t                 wr_vec_q;
  // Slot state and in-order read.
  logic        [    DEPTH-1:0] slot_valid_q;
  logic        [    DEPTH-1:0] slot_valid_d;
  logic        [    SlotW-1:0] head_q;
  logic                        rd_credit;
  logic                        rd_go;
  logic                        rd_inflight_q;
  vtm_wr_vec_t                 ram_rdata;
  // The read credit keeps the output FIFO from filling: its ready is observed by the checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                        out_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic        [  OutCntW-1:0] out_count;
  logic                        free_q;

  // A lane's entry takes its result when empty or granted in this cycle. The lanes' path
  // statistics are for the performance counters (read at the lane port) and are not stored.
  assign lane_rob_ready_o = ~ent_valid_q | arb_grant;
  assign ent_load         = lane_rob_valid_i & lane_rob_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
    end else begin
      ent_valid_q <= ent_load | (ent_valid_q & ~arb_grant);
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_ent
    always_ff @(posedge clk_i) begin
      if (ent_load[l]) begin
        ent_q[l].tag <= lane_rob_data_i[l].tag;
        ent_q[l].llr <= lane_rob_data_i[l].llr;
      end
    end
  end

  vtm_rr_arb #(
      .N(NUM_LANES)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ent_valid_q),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_grant_idx),
      .advance_i  (arb_take)
  );

  always_comb begin
    arb_take = |arb_grant;
    arb_data = ent_q[arb_grant_idx];
  end

  // Write stage register: the entry mux is kept out of the RAM's input timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= arb_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_take) begin
      wr_slot_q <= arb_data.tag.seq[SlotW-1:0];
      wr_vec_q  <= arb_data;
    end
  end

  vtm_ram_1r1w #(
      .WIDTH($bits(vtm_wr_vec_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (wr_valid_q),
      .waddr_i(wr_slot_q),
      .wdata_i(wr_vec_q),
      .re_i   (rd_go),
      .raddr_i(head_q),
      .rdata_o(ram_rdata)
  );

  // The valid bit is set with the RAM write, so a read of the slot comes at least one cycle
  // after the write and returns the new data.
  always_comb begin
    rd_credit = ({1'b0, out_count} + {{OutCntW{1'b0}}, rd_inflight_q}) < (OutCntW + 1)'(OutDepth);
    rd_go = slot_valid_q[head_q] & rd_credit;
    slot_valid_d = slot_valid_q;
    if (rd_go) begin
      slot_valid_d[head_q] = 1'b0;
    end
    if (wr_valid_q) begin
      slot_valid_d[wr_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      head_q        <= '0;
      rd_inflight_q <= 1'b0;
      free_q        <= 1'b0;
    end else begin
      slot_valid_q  <= slot_valid_d;
      rd_inflight_q <= rd_go;
      free_q        <= rd_go;
      if (rd_go) begin
        head_q <= head_q + SlotOne;
      end
    end
  end

  vtm_fifo #(
      .WIDTH($bits(vtm_wr_vec_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_inflight_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(rob_wr_valid_o),
      .out_ready_i(rob_wr_ready_i),
      .out_data_o (rob_wr_vec_o),
      .count_o    (out_count)
  );

  assign rob_dist_free_o = free_q;

endmodule
