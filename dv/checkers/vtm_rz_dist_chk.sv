// vtm_rz_dist_chk: concurrent assertions on vtm_rz_dist, bound into every instance.
// Function: handshake rules on the tile-order input and each QR engine and replay output (both
//   are queued per engine, so they are taken whatever the head of the tile order is); the order
//   queue's head (inside the unit) is popped only while valid, with its tile's last vector sent;
//   each sent vector comes from the source (kind, engine) of the order queue's head; the
//   record-free report follows the sending of the last vector of a group's last TILE_Y tile by
//   one cycle, naming its entry; the lane valid is one-hot or zero; an independent model of
//   every lane's credits (LANE_DEPTH after reset, one per send, one back per credit pulse) never
//   goes below zero or above LANE_DEPTH; at most REORDER_DEPTH vectors are sent and not yet
//   freed by the reorder; sequence numbers count up by one from 0. R RAM of each engine: a
//   shadow count of the queued TILE_H tiles (vector 0 taken at the input, last vector sent)
//   never goes above the six tiles of the queue nor below zero, a vector 0 is refused while six
//   are queued, the unit's tile count equals the shadow, the FIFO region's pointers are apart by
//   the queued groups of one tile (shadow), and the RAM never reads the word it writes.
module vtm_rz_dist_chk
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_QR = 2,
    parameter int unsigned REC_DEPTH = 8,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned LANE_DEPTH = 2,
    parameter int unsigned REORDER_DEPTH = 64,
    // The unit's QR queue holds six tiles (its page); the R RAM's FIFO region has eight entries.
    localparam int unsigned RqTiles = 6,
    localparam int unsigned RqCntW = $clog2(RqTiles + 1),
    localparam int unsigned RqPtrW = 3,
    localparam int unsigned RrAw = $clog2(REC_DEPTH + 8)
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        jm_dist_order_valid_i,
    input logic                                        jm_dist_order_ready_o,
    input vtm_dist_order_t                             jm_dist_order_i,
    input logic            [   NUM_QR-1:0]             qr_dist_valid_i,
    input logic            [   NUM_QR-1:0]             qr_dist_ready_o,
    input vtm_qr_vec_t     [   NUM_QR-1:0]             qr_dist_data_i,
    input logic            [   NUM_QR-1:0]             rep_dist_valid_i,
    input logic            [   NUM_QR-1:0]             rep_dist_ready_o,
    input vtm_rep_vec_t    [   NUM_QR-1:0]             rep_dist_data_i,
    input logic                                        dist_jm_rec_free_valid_o,
    input vtm_rec_free_t                               dist_jm_rec_free_o,
    input logic                                        rob_dist_free_i,
    input logic            [NUM_LANES-1:0]             dist_lane_valid_o,
    input vtm_lane_in_t                                dist_lane_data_o,
    input logic            [NUM_LANES-1:0]             lane_dist_credit_i,
    // Internal: the order queue's head and its pop
    input logic                                        ord_valid,
    input vtm_dist_order_t                             ord,
    input logic                                        ord_pop,
    // Internal: a vector is sent in this cycle (it reaches the lanes two cycles later), with its
    // source kind, engine and header
    input logic                                        sent_now,
    input logic                                        sent_is_y,
    input logic            [ QR_IDX_W-1:0]             sent_engine,
    input logic                                        sent_last,
    input vtm_tile_hdr_t                               sent_hdr,
    // Internal: the R RAM of each engine (queued TILE_H tiles, FIFO region pointers, write and
    // read ports)
    input logic            [   NUM_QR-1:0][RqCntW-1:0] rq_tile_cnt,
    input logic            [   NUM_QR-1:0][RqPtrW-1:0] rq_wr_ptr,
    input logic            [   NUM_QR-1:0][RqPtrW-1:0] rq_rd_ptr,
    input logic            [   NUM_QR-1:0]             rr_we,
    input logic            [   NUM_QR-1:0][  RrAw-1:0] rr_waddr,
    input logic            [   NUM_QR-1:0]             rr_re,
    input logic            [     RrAw-1:0]             rr_raddr
);

  localparam int unsigned LaneCntW = unsigned'($clog2(LANE_DEPTH + 2));
  localparam int unsigned RobCntW = unsigned'($clog2(REORDER_DEPTH + 2));

  logic [NUM_LANES-1:0][LaneCntW-1:0] lane_cnt_q;
  logic [  RobCntW-1:0]               rob_out_q;
  logic [    SEQ_W-1:0]               seq_q;
  logic                               sent;

  assign sent = (dist_lane_valid_o != '0);


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        lane_cnt_q[l] <= LaneCntW'(LANE_DEPTH);
      end
      rob_out_q <= '0;
      seq_q     <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        lane_cnt_q[l] <= lane_cnt_q[l] - LaneCntW'(dist_lane_valid_o[l]) +
            LaneCntW'(lane_dist_credit_i[l]);
      end
      rob_out_q <= rob_out_q + RobCntW'(sent) - RobCntW'(rob_dist_free_i);
      if (sent) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  vtm_hs_chk #(
      .WIDTH($bits(vtm_dist_order_t))
  ) u_order_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(jm_dist_order_valid_i),
      .ready_i(jm_dist_order_ready_o),
      .data_i (jm_dist_order_i)
  );

  // Record-free report: one cycle after the last vector of a group's last TILE_Y tile is sent.
  logic          rf_exp_q;
  vtm_rec_free_t rf_exp_d;
  vtm_rec_free_t rf_exp_data_q;
  logic          rf_exp_now;

  always_comb begin
    rf_exp_now      = sent_now && sent_is_y && sent_last && sent_hdr.group_last;
    rf_exp_d.engine = sent_engine;
    rf_exp_d.rec    = sent_hdr.rec;
  end

  // A sent vector's kind is that of the order entry it belongs to.
  a_sent_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_now |->
      ord_valid && (sent_is_y == (ord.kind == TILE_Y))
      && (sent_hdr.kind == ord.kind)
      && ((NUM_QR == 1) || (sent_engine == ord.engine)))
  else $error("%m: vector sent from a source other than the head of the tile order");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_exp_q <= 1'b0;
    end else begin
      rf_exp_q <= rf_exp_now;
    end
  end

  always_ff @(posedge clk_i) begin
    rf_exp_data_q <= rf_exp_d;
  end

  a_rec_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dist_jm_rec_free_valid_o == rf_exp_q)
      && (!rf_exp_q || (dist_jm_rec_free_o == rf_exp_data_q)))
  else $error("%m: record-free report not one cycle after a group's last vector, or wrong entry");

  a_rec_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dist_jm_rec_free_valid_o |->
      32'(dist_jm_rec_free_o.rec) < REC_DEPTH)
  else $error("%m: record entry outside REC_DEPTH");

  for (genvar e = 0; e < NUM_QR; e++) begin : gen_qr_hs
    vtm_hs_chk #(
        .WIDTH($bits(vtm_qr_vec_t))
    ) u_qr_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(qr_dist_valid_i[e]),
        .ready_i(qr_dist_ready_o[e]),
        .data_i (qr_dist_data_i[e])
    );

    vtm_hs_chk #(
        .WIDTH($bits(vtm_rep_vec_t))
    ) u_rep_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(rep_dist_valid_i[e]),
        .ready_i(rep_dist_ready_o[e]),
        .data_i (rep_dist_data_i[e])
    );

  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_credit
    a_credit_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dist_lane_valid_o[l] |->
        (lane_cnt_q[l] != '0))
    else $error("%m: vector sent to a lane without a credit");

    a_credit_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_dist_credit_i[l] |->
        ((lane_cnt_q[l] - LaneCntW'(dist_lane_valid_o[l])) < LaneCntW'(LANE_DEPTH)))
    else $error("%m: lane returned more credits than it was given");
  end

  a_order_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ord_pop |->
      ord_valid && sent_now && sent_last)
  else $error("%m: order entry popped without a vector sent");

  a_lane_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dist_lane_valid_o))
  else $error("%m: vector sent to more than one lane");

  a_rob_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent |->
      (rob_out_q < RobCntW'(REORDER_DEPTH)) || rob_dist_free_i)
  else $error("%m: more vectors outstanding than reorder slots");

  a_rob_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_dist_free_i |-> (rob_out_q != '0))
  else $error("%m: reorder freed a slot that was not taken");

  a_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent |->
      (dist_lane_data_o.tag.seq == seq_q))
  else $error("%m: sequence numbers not consecutive");

  // R RAM of each engine: shadow counts from the ports and the sent vectors.
  for (genvar e = 0; e < NUM_QR; e++) begin : gen_rq_chk
    logic              vec0_in;
    logic              h_last_sent;
    logic [RqCntW-1:0] sh_tiles_q;
    logic [RqPtrW-1:0] sh_single_q;
    assign vec0_in = qr_dist_valid_i[e] & qr_dist_ready_o[e] & (qr_dist_data_i[e].vec == '0);
    assign h_last_sent = sent_now & !sent_is_y & sent_last & (sent_engine == QR_IDX_W'(e));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sh_tiles_q  <= '0;
        sh_single_q <= '0;
      end else begin
        sh_tiles_q <= sh_tiles_q + RqCntW'(vec0_in) - RqCntW'(h_last_sent);
        sh_single_q <= sh_single_q + RqPtrW'(vec0_in & qr_dist_data_i[e].hdr.group_last)
            - RqPtrW'(h_last_sent & sent_hdr.group_last);
      end
    end

    a_rq_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sh_tiles_q <= RqCntW'(RqTiles))
    else $error("%m: engine %0d: more than %0d TILE_H tiles queued", e, RqTiles);

    a_rq_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) h_last_sent |-> sh_tiles_q != '0)
    else $error("%m: engine %0d: a TILE_H tile sent with none queued", e);

    a_rq_full_refuses :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      qr_dist_valid_i[e] && qr_dist_data_i[e].vec == '0 && sh_tiles_q == RqCntW'(RqTiles)
      |-> !qr_dist_ready_o[e])
    else $error("%m: engine %0d: vector 0 taken with the R queue full", e);

    a_rq_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rq_tile_cnt[e] == sh_tiles_q)
    else $error("%m: engine %0d: tile count %0d, shadow %0d", e, rq_tile_cnt[e], sh_tiles_q);

    a_rq_fifo_ptrs :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      RqPtrW'(rq_wr_ptr[e] - rq_rd_ptr[e]) == sh_single_q)
    else
      $error(
          "%m: engine %0d: R FIFO pointers %0d/%0d, %0d groups of one tile queued",
          e,
          rq_wr_ptr[e],
          rq_rd_ptr[e],
          sh_single_q
      );

    a_rr_no_rdw :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rr_we[e] && rr_re[e] |-> rr_waddr[e] != rr_raddr)
    else $error("%m: engine %0d: R RAM reads the word it writes", e);
  end

endmodule
