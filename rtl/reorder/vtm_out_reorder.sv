// vtm_out_reorder: output reorder buffer between the detection lanes and the write DMA.
// Function: DEPTH slots in a vtm_ram_1r1w, indexed by the low bits of tag.seq, with a valid flop
//   per slot. Lanes deliver results in any order through a round-robin arbiter onto the single
//   write port: the distributor sends at most one vector per cycle, so the lanes together
//   deliver at most one per cycle on average, and one write port suffices (a lane waits at most
//   NUM_LANES-1 cycles for its grant); a write port per lane would need NUM_LANES times the RAM
//   ports for no throughput gain. Every slot was reserved by the distributor before the vector
//   was sent, so a lane never waits for space. The slot of the next sequence number is read as
//   soon as its valid bit is set, and vectors leave strictly in sequence order; each read frees
//   its slot with one rob_dist_free_o pulse.
// Latency: lane handshake to RAM write 1 cycle, valid bit 1 cycle later, RAM read 1 cycle, output
//   FIFO 1 cycle: a vector that is next in order leaves 4 cycles after its lane handshake.
// Throughput: one vector in and one out per cycle.
// Handshakes: lane_rob valid/ready per lane (ready is the arbiter grant); rob_wr valid/ready
//   from a FIFO with registered outputs; rob_dist_free_o single-cycle pulse.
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

  // Lane arbitration and write stage.
  logic          [NUM_LANES-1:0] arb_grant;
  logic          [ LaneIdxW-1:0] arb_grant_idx;
  logic                          arb_take;
  // The lanes' path statistics are for the performance counters and are not stored.
  // verilator lint_off UNUSEDSIGNAL
  vtm_lane_out_t                 arb_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                          wr_valid_q;
  logic          [    SlotW-1:0] wr_slot_q;
  vtm_wr_vec_t                   wr_vec_q;
  // Slot state and in-order read.
  logic          [    DEPTH-1:0] slot_valid_q;
  logic          [    DEPTH-1:0] slot_valid_d;
  logic          [    SlotW-1:0] head_q;
  logic                          rd_credit;
  logic                          rd_go;
  logic                          rd_inflight_q;
  vtm_wr_vec_t                   ram_rdata;
  // The read credit keeps the output FIFO from filling: its ready is observed by the checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                          out_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic          [  OutCntW-1:0] out_count;
  logic                          free_q;

  vtm_rr_arb #(
      .N(NUM_LANES)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lane_rob_valid_i),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_grant_idx),
      .advance_i  (arb_take)
  );

  always_comb begin
    arb_take         = |arb_grant;
    arb_data         = lane_rob_data_i[arb_grant_idx];
    lane_rob_ready_o = arb_grant;
  end

  // Write stage register: the lane mux is kept out of the RAM's input timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= arb_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_take) begin
      wr_slot_q    <= arb_data.tag.seq[SlotW-1:0];
      wr_vec_q.tag <= arb_data.tag;
      wr_vec_q.llr <= arb_data.llr;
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
