// vtm_rz_dist: R/z distributor from the QR engines to the detection lanes.
// Function: the head of the tile-order FIFO (engine index per tile, in dispatch order, from the
//   job manager) says which engine's output is next; that engine's vectors are taken in order
//   until the tile's last one, which pops the FIFO entry. Each vector gets the next global
//   sequence number (its reorder slot is the number's low bits) and needs a free reorder slot
//   (a credit counter of REORDER_DEPTH, returned by the reorder's free pulses) and a lane
//   credit. The tag is built here: LLR address of the tile's first vector, then accumulated by
//   llr_bytes per vector; vec_index = vec_first + vec; job_last on the last vector of the job's
//   last tile; killed from the kill mask or the tile's read error. The vector goes to the
//   lowest-index lane holding a credit (credits = lane input FIFO depth, one returned per lane
//   pop). R travels with every vector, so nothing is cached here.
// Latency: one cycle (output register).
// Throughput: one vector per cycle.
// Handshakes: jm_dist_order valid/ready (popped with the tile's last vector); qr_dist valid/ready
//   per engine (ready only for the engine at the FIFO head); dist_lane: credit-based, a
//   one-hot valid per lane with one shared data bus; lane_dist_credit_i and rob_dist_free_i
//   single-cycle pulses.
module vtm_rz_dist
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_QR = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned LANE_DEPTH = 2,
    parameter int unsigned REORDER_DEPTH = 64
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Tile order from the job manager: engine of the next tile
    input  logic                          jm_dist_order_valid_i,
    output logic                          jm_dist_order_ready_o,
    input  logic          [ QR_IDX_W-1:0] jm_dist_order_engine_i,
    // Vectors from the QR engines, tile order per engine
    input  logic          [   NUM_QR-1:0] qr_dist_valid_i,
    output logic          [   NUM_QR-1:0] qr_dist_ready_o,
    input  vtm_qr_vec_t   [   NUM_QR-1:0] qr_dist_data_i,
    // Kill mask from the job manager
    input  vtm_ctx_mask_t                 kill_mask_i,
    // Reorder slot freed (pulse per released vector)
    input  logic                          rob_dist_free_i,
    // Vectors to the lanes: credit-based, one valid per lane, shared data
    output logic          [NUM_LANES-1:0] dist_lane_valid_o,
    output vtm_lane_in_t                  dist_lane_data_o,
    input  logic          [NUM_LANES-1:0] lane_dist_credit_i,
    // Stall status for the debug counters: the next vector is offered and waits for a lane
    // credit, or for a reorder slot (levels, combinational)
    output logic                          dist_dbg_no_credit_o,
    output logic                          dist_dbg_no_slot_o
);

  localparam logic [SEQ_W-1:0] SeqOne = 1;
  localparam logic [NUM_LANES-1:0] LaneOne = 1;
  localparam int unsigned LaneCntW = unsigned'($clog2(LANE_DEPTH + 1));
  localparam int unsigned RobCntW = unsigned'($clog2(REORDER_DEPTH + 1));

  if ((NUM_QR < 1) || (NUM_QR > QR_LIMIT)) begin : gen_qr_check
    $error("vtm_rz_dist: NUM_QR must be 1..QR_LIMIT");
  end
  if ((NUM_LANES < 1) || (NUM_LANES > LANES_LIMIT)) begin : gen_lanes_check
    $error("vtm_rz_dist: NUM_LANES must be 1..LANES_LIMIT");
  end
  if (LANE_DEPTH < 1) begin : gen_lane_depth_check
    $error("vtm_rz_dist: LANE_DEPTH must be at least 1");
  end
  if ((REORDER_DEPTH < 2) || (REORDER_DEPTH > REORDER_LIMIT) ||
      ((REORDER_DEPTH & (REORDER_DEPTH - 1)) != 0)) begin : gen_rob_check
    $error("vtm_rz_dist: REORDER_DEPTH must be a power of two, 2..REORDER_LIMIT");
  end

  // Selected engine output.
  logic         [ QR_IDX_W-1:0]               sel_engine;
  logic                                       sel_valid;
  vtm_qr_vec_t                                sel;
  // Credits.
  logic         [NUM_LANES-1:0]               lane_avail;
  logic         [NUM_LANES-1:0]               lane_pick;
  // Credit levels are observed by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic         [NUM_LANES-1:0][LaneCntW-1:0] lane_count;
  logic         [  RobCntW-1:0]               rob_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       rob_avail;
  logic                                       send;
  // Tag state.
  logic         [    SEQ_W-1:0]               seq_q;
  logic         [   AXI_AW-1:0]               llr_acc_q;
  logic         [   AXI_AW-1:0]               llr_addr;
  vtm_lane_in_t                               lane_in;
  logic         [NUM_LANES-1:0]               valid_q;
  vtm_lane_in_t                               data_q;

  // The FIFO head selects the engine (a single engine ignores the index).
  always_comb begin
    sel_engine = (NUM_QR > 1) ? jm_dist_order_engine_i : '0;
    sel_valid  = jm_dist_order_valid_i & qr_dist_valid_i[sel_engine];
    sel        = qr_dist_data_i[sel_engine];
  end

  // Lowest-index lane with a credit: x & -x.
  always_comb begin
    lane_pick = lane_avail & (~lane_avail + LaneOne);
    send      = sel_valid & rob_avail & (lane_avail != '0);
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      qr_dist_ready_o[e] = send && (sel_engine == QR_IDX_W'(e));
    end
    jm_dist_order_ready_o = send & sel.last;
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_credit
    vtm_credit_cnt #(
        .MAX(LANE_DEPTH)
    ) u_lane_credit (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .take_i (send & lane_pick[l]),
        .give_i (lane_dist_credit_i[l]),
        .avail_o(lane_avail[l]),
        .count_o(lane_count[l])
    );
  end

  vtm_credit_cnt #(
      .MAX(REORDER_DEPTH)
  ) u_rob_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (send),
      .give_i (rob_dist_free_i),
      .avail_o(rob_avail),
      .count_o(rob_count)
  );

  // Tag: the LLR address of vector 0 comes from the tile header, later ones accumulate.
  always_comb begin
    llr_addr              = (sel.vec == '0) ? sel.hdr.llr_addr : llr_acc_q;
    lane_in.tag.ctx       = sel.hdr.ctx;
    lane_in.tag.ring      = sel.hdr.ring;
    lane_in.tag.seq       = seq_q;
    lane_in.tag.vec_index = sel.hdr.vec_first + VCOUNT_W'(sel.vec);
    lane_in.tag.llr_addr  = llr_addr;
    lane_in.tag.llr_bytes = sel.hdr.llr_bytes;
    lane_in.tag.job_last  = sel.hdr.job_last & sel.last;
    lane_in.tag.killed    = kill_mask_i[sel.hdr.ctx] | sel.err;
    lane_in.tag.capture   = sel.hdr.capture;
    lane_in.params        = sel.hdr.params;
    lane_in.r             = sel.r;
    lane_in.z             = sel.z;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q   <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= send ? lane_pick : '0;
      if (send) begin
        seq_q <= seq_q + SeqOne;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      llr_acc_q <= llr_addr + AXI_AW'(sel.hdr.llr_bytes);
      data_q    <= lane_in;
    end
  end

  assign dist_lane_valid_o    = valid_q;
  assign dist_lane_data_o     = data_q;
  assign dist_dbg_no_credit_o = sel_valid & (lane_avail == '0);
  assign dist_dbg_no_slot_o   = sel_valid & ~rob_avail;

endmodule
