// vtm_rz_dist: R/z distributor from the QR engines and rotation replays to the detection lanes.
// Function: the head of the tile-order FIFO (engine and kind per tile, dispatch order) names the
//   source of the next tile: the engine's QR output (TILE_H, through a queue of six tiles) or its
//   replay (TILE_Y, a queue of two tiles), queues filled at the sources' pace; vectors in order,
//   the last pops the entry, so tiles follow each other with no gap. R is kept per engine in a
//   vtm_ram_1r1w, written when vector 0 of a TILE_H tile arrives: at the group's record entry
//   for a tile that opens a group, else in a FIFO region; read when each vector is sent (the
//   group's entry for TILE_Y vectors). A group's last vector pulses the entry's free report. Each
//   vector takes the next sequence number, a reorder credit (REORDER_DEPTH) and a lane credit
//   (credits = lane FIFO depth; round robin among the lanes holding all their credits, else
//   among the lanes holding one); its tag: LLR address from the tile header then accumulated,
//   vec_index = vec_first + vec, job_last on the job's last vector, killed from the kill mask or
//   the tile's read error.
// Latency: four cycles (input queue, send register, R RAM read stage, output register); the
//   tile order passes a two-entry queue first. Throughput: one vector per cycle, also across tiles.
// Handshakes: jm_dist_order valid/ready into the order queue (its head popped with the tile's
//   last vector); qr_dist and rep_dist valid/ready into the queues (ready while there is room);
//   dist_lane credit-based, one-hot valid per lane, shared data; lane_dist_credit_i,
//   rob_dist_free_i and dist_jm_rec_free_valid_o single-cycle pulses.
module vtm_rz_dist
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_QR = 2,
    parameter int unsigned REC_DEPTH = 8,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned LANE_DEPTH = 2,
    parameter int unsigned REORDER_DEPTH = 64
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Tile order from the job manager: engine and kind of the next tile
    input  logic                            jm_dist_order_valid_i,
    output logic                            jm_dist_order_ready_o,
    input  vtm_dist_order_t                 jm_dist_order_i,
    // Vectors from the QR engines (TILE_H tiles), tile order per engine
    input  logic            [   NUM_QR-1:0] qr_dist_valid_i,
    output logic            [   NUM_QR-1:0] qr_dist_ready_o,
    input  vtm_qr_vec_t     [   NUM_QR-1:0] qr_dist_data_i,
    // Vectors from the rotation replays (TILE_Y tiles), tile order per engine
    input  logic            [   NUM_QR-1:0] rep_dist_valid_i,
    output logic            [   NUM_QR-1:0] rep_dist_ready_o,
    input  vtm_rep_vec_t    [   NUM_QR-1:0] rep_dist_data_i,
    // Record entry free report to the job manager
    output logic                            dist_jm_rec_free_valid_o,
    output vtm_rec_free_t                   dist_jm_rec_free_o,
    // Kill mask from the job manager
    input  vtm_ctx_mask_t                   kill_mask_i,
    // Reorder slot freed (pulse per released vector)
    input  logic                            rob_dist_free_i,
    // Vectors to the lanes: credit-based, one valid per lane, shared data
    output logic            [NUM_LANES-1:0] dist_lane_valid_o,
    output vtm_lane_in_t                    dist_lane_data_o,
    input  logic            [NUM_LANES-1:0] lane_dist_credit_i,
    // Stall status for the debug counters: the next vector is offered and waits for a lane
    // credit, or for a reorder slot (levels, combinational)
    output logic                            dist_dbg_no_credit_o,
    output logic                            dist_dbg_no_slot_o
);

  localparam logic [SEQ_W-1:0] SeqOne = 1;
  localparam int unsigned LaneCntW = unsigned'($clog2(LANE_DEPTH + 1));
  localparam int unsigned LaneIdxW = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned RobCntW = unsigned'($clog2(REORDER_DEPTH + 1));
  localparam int unsigned RecIdxW = $clog2(REC_DEPTH);
  // R RAM of each engine: REC_DEPTH group entries, then a FIFO region for the R of the queued
  // TILE_H tiles that are groups of one tile (at most QrQueueTiles of them are queued).
  localparam int unsigned RFifoDepth = 8;
  localparam int unsigned RFifoW = $clog2(RFifoDepth);
  localparam int unsigned RRamDepth = REC_DEPTH + RFifoDepth;
  localparam int unsigned RRamAw = $clog2(RRamDepth);
  localparam int unsigned RepQueueDepth = 2 * Y_PER_TILE;
  localparam int unsigned QrQueueTiles = 6;
  localparam int unsigned QrQueueDepth = QrQueueTiles * Y_PER_TILE;
  localparam int unsigned TileCntW = $clog2(QrQueueTiles + 1);
  localparam logic [TileCntW-1:0] TileCntOne = 1;
  localparam logic [RFifoW-1:0] RFifoOne = 1;

  // The vector taken from either source, in one format.
  typedef struct packed {
    vtm_tile_hdr_t   hdr;
    logic [YT_W-1:0] vec;
    logic            last;
    logic            err;
    vtm_zvec_t       z;
  } vtm_dist_src_t;

  // R as the RAM's word (a struct, so that it converts to and from the RAM's vector).
  typedef struct packed {vtm_rmat_t r;} vtm_dist_rword_t;

  // The lane payload without R, which the output register takes from the R RAM a cycle after
  // the send.
  typedef struct packed {
    vtm_vec_tag_t    tag;
    vtm_det_params_t params;
    vtm_zvec_t       z;
  } vtm_dist_s1_t;

  if ((NUM_QR < 1) || (NUM_QR > QR_LIMIT)) begin : gen_qr_check
    $error("vtm_rz_dist: NUM_QR must be 1..QR_LIMIT");
  end
  if ((REC_DEPTH < 2) || (REC_DEPTH > REC_DEPTH_MAX) || ((REC_DEPTH & (REC_DEPTH - 1)) != 0))
  begin : gen_rec_check
    $error("vtm_rz_dist: REC_DEPTH must be a power of two, 2..REC_DEPTH_MAX");
  end
  if ((NUM_LANES < 1) || (NUM_LANES > LANES_LIMIT)) begin : gen_lanes_check
    $error("vtm_rz_dist: NUM_LANES must be 1..LANES_LIMIT");
  end
  if (QrQueueTiles > RFifoDepth) begin : gen_rfifo_check
    $error("vtm_rz_dist: the R FIFO region must hold every queued TILE_H tile");
  end
  if (LANE_DEPTH < 1) begin : gen_lane_depth_check
    $error("vtm_rz_dist: LANE_DEPTH must be at least 1");
  end
  if ((REORDER_DEPTH < 2) || (REORDER_DEPTH > REORDER_LIMIT) ||
      ((REORDER_DEPTH & (REORDER_DEPTH - 1)) != 0)) begin : gen_rob_check
    $error("vtm_rz_dist: REORDER_DEPTH must be a power of two, 2..REORDER_LIMIT");
  end

  // QR vectors queued per engine: z and tags per vector, R per tile (see below).
  logic            [   NUM_QR-1:0]               hq_valid;
  logic            [   NUM_QR-1:0]               hq_ready;
  vtm_rep_vec_t    [   NUM_QR-1:0]               hq_data;
  logic            [   NUM_QR-1:0]               hr_pop;
  logic            [   NUM_QR-1:0][  RFifoW-1:0] hr_rd_ptr;
  // R RAM state of each engine, observed by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic            [   NUM_QR-1:0][TileCntW-1:0] rq_tile_cnt;
  logic            [   NUM_QR-1:0][  RFifoW-1:0] rq_wr_ptr;
  logic            [   NUM_QR-1:0]               rr_we;
  logic            [   NUM_QR-1:0][  RRamAw-1:0] rr_waddr_eng;
  // verilator lint_on UNUSEDSIGNAL
  vtm_dist_rword_t [   NUM_QR-1:0]               rr_rdata;
  // Replay vectors queued per engine (see below).
  logic            [   NUM_QR-1:0]               yq_valid;
  logic            [   NUM_QR-1:0]               yq_ready;
  vtm_rep_vec_t    [   NUM_QR-1:0]               yq_data;
  // Tile order queue head.
  logic                                          ord_valid;
  vtm_dist_order_t                               ord;
  logic                                          ord_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic            [          1:0]               ord_count;  // fill level, unused
  // verilator lint_on UNUSEDSIGNAL
  // Selected source.
  logic            [ QR_IDX_W-1:0]               sel_engine;
  logic                                          sel_is_y;
  logic                                          sel_valid;
  vtm_dist_src_t                                 sel;
  // Credits.
  logic            [NUM_LANES-1:0]               lane_avail;
  logic            [NUM_LANES-1:0]               lane_empty;
  logic            [NUM_LANES-1:0]               lane_cand;
  logic            [NUM_LANES-1:0]               lane_pick;
  logic            [NUM_LANES-1:0][LaneCntW-1:0] lane_count;
  // The lane arbiter's one-hot grant is used, its index is not; the reorder credit level is
  // observed by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic            [ LaneIdxW-1:0]               lane_pick_idx;
  logic            [  RobCntW-1:0]               rob_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          rob_avail;
  logic                                          send;
  // R RAM read of the vector sent: address and enables at the send, then registered into the
  // RAMs' read ports (the address would otherwise run from the order queue's head through the
  // source selection to every read-address pin of both engines' RAMs in the send cycle).
  logic            [   NUM_QR-1:0]               rr_re_d;
  logic            [   RRamAw-1:0]               rr_raddr_d;
  logic            [   NUM_QR-1:0]               rr_re;
  logic            [   RRamAw-1:0]               rr_raddr;
  // Tag state.
  logic            [    SEQ_W-1:0]               seq_q;
  logic            [   AXI_AW-1:0]               llr_acc_q;
  logic            [   AXI_AW-1:0]               llr_addr;
  vtm_dist_s1_t                                  lane_in;
  // Send register, read stage of the R store, then the output register.
  logic            [NUM_LANES-1:0]               valid_s0_q;
  vtm_dist_s1_t                                  data_s0_q;
  logic            [ QR_IDX_W-1:0]               eng_s0_q;
  logic            [NUM_LANES-1:0]               valid_s1_q;
  vtm_dist_s1_t                                  data_s1_q;
  logic            [ QR_IDX_W-1:0]               eng_s1_q;
  logic            [NUM_LANES-1:0]               valid_q;
  vtm_lane_in_t                                  data_q;
  logic                                          rec_free_valid_q;
  vtm_rec_free_t                                 rec_free_q;

  // Each QR engine's vectors are taken into a queue of QrQueueTiles tiles as they come, its R
  // once per tile (with vector 0) into the engine's R RAM, at most QrQueueTiles tiles at a time.
  // The engine's output stage is then free for its next tile, so the next record reaches the
  // replay at the engine's pace: a group's TILE_Y vectors come out of the replay about its
  // latency (129 cycles) after the record, and without the queue the engine would hold its next
  // tile (and record) until the distributor has sent the group, one group per engine every
  // record-to-replay-output time. Six tiles: at the engine's full rate (one tile per 39 cycles)
  // the tiles that follow a group's TILE_H tile arrive while its TILE_Y tiles are still in the
  // replay (about 129 cycles plus 16 per tile); a shallower queue fills and holds the engine past
  // its 40-cycle interval. The vector queue is a vtm_fifo_ram (storage in a vtm_ram_1r1w behind
  // a two-entry flop stage): at its ports the same cycle for cycle as a flop vtm_fifo.
  // R RAM of the engine (vtm_ram_1r1w, one write port: only this engine's vector 0 writes it):
  // the R of a tile that opens a group goes to the group's record entry hdr.rec, where the
  // group's TILE_Y vectors read it too; the entry's previous group has sent its last vector
  // before the entry was freed and given to this group, so the write never meets a read still
  // due. The R of a group of one tile goes to the FIFO region, popped with the tile's last
  // vector. Every vector reads its R when it is sent; the output register takes it a cycle later.
  for (genvar e = 0; e < NUM_QR; e++) begin : gen_qr_queue
    vtm_rep_vec_t                                 hq_in;
    logic                                         hq_in_ready;
    logic                                         vec0;
    logic                                         r_push;
    logic                                         r_push_fifo;
    logic            [              TileCntW-1:0] tile_cnt_q;
    logic            [              TileCntW-1:0] tile_cnt_d;
    logic                                         tile_room_q;
    logic            [                RFifoW-1:0] fifo_wr_ptr_q;
    logic            [                RFifoW-1:0] fifo_rd_ptr_q;
    logic            [                RRamAw-1:0] rr_waddr;
    vtm_dist_rword_t                              rr_wdata;
    // The fill level is not needed.
    // verilator lint_off UNUSEDSIGNAL
    logic            [$clog2(QrQueueDepth+1)-1:0] hq_count;
    // verilator lint_on UNUSEDSIGNAL

    assign vec0               = (qr_dist_data_i[e].vec == '0);
    assign hq_in.hdr          = qr_dist_data_i[e].hdr;
    assign hq_in.vec          = qr_dist_data_i[e].vec;
    assign hq_in.last         = qr_dist_data_i[e].last;
    assign hq_in.err          = qr_dist_data_i[e].err;
    assign hq_in.z            = qr_dist_data_i[e].z;
    assign rr_wdata.r         = qr_dist_data_i[e].r;
    // A tile's vector 0 needs room for its R as well (at most QrQueueTiles tiles queued).
    assign qr_dist_ready_o[e] = hq_in_ready & (~vec0 | tile_room_q);
    assign r_push             = qr_dist_valid_i[e] & vec0 & hq_in_ready & tile_room_q;
    assign r_push_fifo        = r_push & qr_dist_data_i[e].hdr.group_last;

    vtm_fifo_ram #(
        .WIDTH($bits(vtm_rep_vec_t)),
        .DEPTH(QrQueueDepth)
    ) u_h_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (qr_dist_valid_i[e] & (~vec0 | tile_room_q)),
        .in_ready_o (hq_in_ready),
        .in_data_i  (hq_in),
        .out_valid_o(hq_valid[e]),
        .out_ready_i(hq_ready[e]),
        .out_data_o (hq_data[e]),
        .count_o    (hq_count)
    );

    // Queued TILE_H tiles: one more with each vector 0 taken, one less with each tile's last
    // vector sent; the input takes a vector 0 while fewer than QrQueueTiles are queued.
    always_comb begin
      tile_cnt_d = tile_cnt_q;
      if (r_push && !hr_pop[e]) begin
        tile_cnt_d = tile_cnt_q + TileCntOne;
      end else if (!r_push && hr_pop[e]) begin
        tile_cnt_d = tile_cnt_q - TileCntOne;
      end
    end

    // FIFO region pointers: written with the R of a group of one tile, read (popped) with its
    // last vector; RFifoDepth >= QrQueueTiles, so a queued entry is never overwritten.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tile_cnt_q    <= '0;
        tile_room_q   <= 1'b1;
        fifo_wr_ptr_q <= '0;
        fifo_rd_ptr_q <= '0;
      end else begin
        tile_cnt_q  <= tile_cnt_d;
        tile_room_q <= (tile_cnt_d != TileCntW'(QrQueueTiles));
        if (r_push_fifo) begin
          fifo_wr_ptr_q <= fifo_wr_ptr_q + RFifoOne;
        end
        if (hr_pop[e] && hq_data[e].hdr.group_last) begin
          fifo_rd_ptr_q <= fifo_rd_ptr_q + RFifoOne;
        end
      end
    end

    assign hr_rd_ptr[e] = fifo_rd_ptr_q;
    assign rq_tile_cnt[e] = tile_cnt_q;
    assign rq_wr_ptr[e] = fifo_wr_ptr_q;
    assign rr_we[e] = r_push;
    assign rr_waddr_eng[e] = rr_waddr;
    assign rr_waddr = r_push_fifo ? RRamAw'(REC_DEPTH) + RRamAw'(fifo_wr_ptr_q)
                                  : RRamAw'(qr_dist_data_i[e].hdr.rec[RecIdxW-1:0]);

    vtm_ram_1r1w #(
        .WIDTH($bits(vtm_dist_rword_t)),
        .DEPTH(RRamDepth)
    ) u_r_ram (
        .clk_i  (clk_i),
        .we_i   (r_push),
        .waddr_i(rr_waddr),
        .wdata_i(rr_wdata),
        .re_i   (rr_re[e]),
        .raddr_i(rr_raddr),
        .rdata_o(rr_rdata[e])
    );
  end

  // Each replay's vectors are taken into a queue of two tiles as they come, whatever tile the
  // order FIFO is at: a replay produces a vector per 4 cycles, and a group's TILE_Y vectors
  // would otherwise leave at that rate while the other engine's tiles wait behind them in tile
  // order. With the queue, a replay works on its next group while the distributor still sends
  // the other engine's group, and a TILE_Y tile then leaves at one vector per cycle.
  for (genvar e = 0; e < NUM_QR; e++) begin : gen_rep_queue
    // The fill level is not needed.
    // verilator lint_off UNUSEDSIGNAL
    logic [$clog2(RepQueueDepth+1)-1:0] yq_count;
    // verilator lint_on UNUSEDSIGNAL
    vtm_fifo_ram #(
        .WIDTH($bits(vtm_rep_vec_t)),
        .DEPTH(RepQueueDepth)
    ) u_y_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (rep_dist_valid_i[e]),
        .in_ready_o (rep_dist_ready_o[e]),
        .in_data_i  (rep_dist_data_i[e]),
        .out_valid_o(yq_valid[e]),
        .out_ready_i(yq_ready[e]),
        .out_data_o (yq_data[e]),
        .count_o    (yq_count)
    );
  end

  // The tile order enters a two-entry queue, so that the engine and kind that select the queue
  // heads come from local flops and no path runs from the order input to the order ready (the
  // job manager pushes an entry when it dispatches the tile, long before the tile's first vector
  // comes here, so the queue's cycle costs no throughput).
  vtm_fifo #(
      .WIDTH($bits(vtm_dist_order_t)),
      .DEPTH(2)
  ) u_order_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (jm_dist_order_valid_i),
      .in_ready_o (jm_dist_order_ready_o),
      .in_data_i  (jm_dist_order_i),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_pop),
      .out_data_o (ord),
      .count_o    (ord_count)
  );

  // The order queue's head selects the engine (a single engine ignores the index) and the
  // source.
  always_comb begin
    sel_engine = (NUM_QR > 1) ? ord.engine : '0;
    sel_is_y   = (ord.kind == TILE_Y);
    if (sel_is_y) begin
      sel_valid = ord_valid & yq_valid[sel_engine];
      sel.hdr   = yq_data[sel_engine].hdr;
      sel.vec   = yq_data[sel_engine].vec;
      sel.last  = yq_data[sel_engine].last;
      sel.err   = yq_data[sel_engine].err;
      sel.z     = yq_data[sel_engine].z;
    end else begin
      // A queued vector's R was written with the tile's vector 0, so it is there.
      sel_valid = ord_valid & hq_valid[sel_engine];
      sel.hdr   = hq_data[sel_engine].hdr;
      sel.vec   = hq_data[sel_engine].vec;
      sel.last  = hq_data[sel_engine].last;
      sel.err   = hq_data[sel_engine].err;
      sel.z     = hq_data[sel_engine].z;
    end
  end

  // Lane choice: round robin among the lanes that hold all their credits (nothing queued or on
  // the way, so the vector starts at the lane's next intake), else among the lanes that hold
  // one. A fixed lowest-index choice sends each vector to lane 0 whenever it has a credit: when
  // the reorder credits are the limit (each freed slot lets one vector go), lane 0 regains its
  // credit first and takes the next vector every time, consecutive sequence numbers queue in
  // one lane, the other lanes starve, and the in-order release advances at one lane's rate
  // (measured: runs of ten vectors, one per 10 cycles, in make run-top_throughput).
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_empty[l] = (lane_count[l] == LaneCntW'(LANE_DEPTH));
    end
    lane_cand = (lane_empty != '0) ? lane_empty : lane_avail;
    send      = sel_valid & rob_avail & (lane_avail != '0);
  end

  vtm_rr_arb #(
      .N(NUM_LANES)
  ) u_lane_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lane_cand),
      .grant_o    (lane_pick),
      .grant_idx_o(lane_pick_idx),
      .advance_i  (send)
  );

  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      hq_ready[e] = send && !sel_is_y && (sel_engine == QR_IDX_W'(e));
      hr_pop[e]   = send && !sel_is_y && sel.last && (sel_engine == QR_IDX_W'(e));
      rr_re_d[e]  = send && (sel_engine == QR_IDX_W'(e));
      yq_ready[e] = send && sel_is_y && (sel_engine == QR_IDX_W'(e));
    end
    ord_pop = send & sel.last;
  end

  // R RAM read of the vector sent: the group's entry for a TILE_Y vector and for a TILE_H tile
  // that opens a group, the FIFO region's head for a group of one tile. The R of a group is
  // written with its TILE_H tile's vector 0 when it arrives, at least a cycle before the send of
  // that vector (the queue's latency), so the read, a cycle after the send, never meets the
  // write of its own R; an entry's next group writes it only after its free report (a cycle
  // after the last send) has reached the job manager and a new group's tile has come back.
  always_comb begin
    if (!sel_is_y && sel.hdr.group_last) begin
      rr_raddr_d = RRamAw'(REC_DEPTH) + RRamAw'(hr_rd_ptr[sel_engine]);
    end else begin
      rr_raddr_d = RRamAw'(sel.hdr.rec[RecIdxW-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_re <= '0;
    end else begin
      rr_re <= rr_re_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      rr_raddr <= rr_raddr_d;
    end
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
    lane_in.z             = sel.z;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q            <= '0;
      valid_s0_q       <= '0;
      valid_s1_q       <= '0;
      valid_q          <= '0;
      rec_free_valid_q <= 1'b0;
    end else begin
      valid_s0_q       <= send ? lane_pick : '0;
      valid_s1_q       <= valid_s0_q;
      valid_q          <= valid_s1_q;
      rec_free_valid_q <= send && sel_is_y && sel.last && sel.hdr.group_last;
      if (send) begin
        seq_q <= seq_q + SeqOne;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      llr_acc_q <= llr_addr + AXI_AW'(sel.hdr.llr_bytes);
      data_s0_q <= lane_in;
      eng_s0_q  <= sel_engine;
    end
    if (valid_s0_q != '0) begin
      data_s1_q <= data_s0_q;
      eng_s1_q  <= eng_s0_q;
    end
    if (send && sel_is_y && sel.last && sel.hdr.group_last) begin
      rec_free_q.engine <= sel_engine;
      rec_free_q.rec    <= sel.hdr.rec;
    end
  end

  // Output register: R from the R RAM of the vector's engine, read in the cycle after the send.
  always_ff @(posedge clk_i) begin
    if (valid_s1_q != '0) begin
      data_q.tag    <= data_s1_q.tag;
      data_q.params <= data_s1_q.params;
      data_q.z      <= data_s1_q.z;
      data_q.r      <= rr_rdata[eng_s1_q].r;
    end
  end

  assign dist_lane_valid_o        = valid_q;
  assign dist_lane_data_o         = data_q;
  assign dist_jm_rec_free_valid_o = rec_free_valid_q;
  assign dist_jm_rec_free_o       = rec_free_q;
  assign dist_dbg_no_credit_o     = sel_valid & (lane_avail == '0);
  assign dist_dbg_no_slot_o       = sel_valid & ~rob_avail;

endmodule
