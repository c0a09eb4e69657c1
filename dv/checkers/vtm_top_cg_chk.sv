// vtm_top_cg_chk: assertions for the coarse clock gating of vtm_top, bound into vtm_top (bind
//   below; listed in dv/tb/dv_top.f and dv/checkers/checkers.f).
// Function: in a cycle whose closing edge the gate of a unit suppresses (gated flag of
//   vtm_cg_ctrl, the enable the gate's latch takes), the unit is neither offered nor holding
//   work. A QR engine with its replay: no element offered by its tile buffer, no y vector offered
//   to the replay, no output or direction record offered, no tile inside the engine (from its
//   first element taken to its last vector taken) and no y vector inside the replay. A lane: no
//   vector sent by the distributor, no output offered, no vector inside (sent, LLRs not yet
//   taken). The occupancies are counted here from the handshakes, independently of the gate
//   controller's own count. The gated flags are 0 in test mode and while CTRL.CG_DIS is 1.
module vtm_top_cg_chk
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        test_mode_i,
    input logic                        cg_dis_i,
    input logic        [   NUM_QR-1:0] eng_gated,
    input logic        [NUM_LANES-1:0] lane_gated,
    // QR engine and replay handshakes
    input logic        [   NUM_QR-1:0] tb_qr_valid,
    input logic        [   NUM_QR-1:0] tb_qr_ready,
    input vtm_qr_in_t  [   NUM_QR-1:0] tb_qr_data,
    input logic        [   NUM_QR-1:0] tb_rep_valid,
    input logic        [   NUM_QR-1:0] tb_rep_ready,
    input logic        [   NUM_QR-1:0] qr_dist_valid,
    input logic        [   NUM_QR-1:0] qr_dist_ready,
    input vtm_qr_vec_t [   NUM_QR-1:0] qr_dist_data,
    input logic        [   NUM_QR-1:0] qr_rep_valid,
    input logic        [   NUM_QR-1:0] rep_dist_valid,
    input logic        [   NUM_QR-1:0] rep_dist_ready,
    // Lane handshakes
    input logic        [NUM_LANES-1:0] dist_lane_valid,
    input logic        [NUM_LANES-1:0] lane_rob_valid,
    input logic        [NUM_LANES-1:0] lane_rob_ready
);

  int unsigned qr_tiles_q[NUM_QR];
  int unsigned rep_vecs_q[NUM_QR];
  int unsigned lane_vecs_q[NUM_LANES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NUM_QR; e++) begin
        qr_tiles_q[e] <= 0;
        rep_vecs_q[e] <= 0;
      end
      for (int l = 0; l < NUM_LANES; l++) lane_vecs_q[l] <= 0;
    end else begin
      for (int e = 0; e < NUM_QR; e++) begin
        qr_tiles_q[e] <= qr_tiles_q[e] + int'(tb_qr_valid[e] && tb_qr_ready[e] && tb_qr_data[e].first)
            - int'(qr_dist_valid[e] && qr_dist_ready[e] && qr_dist_data[e].last);
        rep_vecs_q[e] <= rep_vecs_q[e] + int'(tb_rep_valid[e] && tb_rep_ready[e]) -
            int'(rep_dist_valid[e] && rep_dist_ready[e]);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_vecs_q[l] <= lane_vecs_q[l] + int'(dist_lane_valid[l]) -
            int'(lane_rob_valid[l] && lane_rob_ready[l]);
      end
    end
  end

  for (genvar e = 0; e < NUM_QR; e++) begin : gen_eng
    a_eng_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(eng_gated[e] && (tb_qr_valid[e] || tb_rep_valid[e])))
    else $error("%m: engine %0d offered work while its clock is off", e);

    a_eng_holding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(eng_gated[e] && ((qr_tiles_q[e] != 0) || (rep_vecs_q[e] != 0) || qr_dist_valid[e] ||
                           qr_rep_valid[e] || rep_dist_valid[e])))
    else
      $error(
          "%m: engine %0d holds work while its clock is off (%0d tiles, %0d y vectors)",
          e,
          qr_tiles_q[e],
          rep_vecs_q[e]
      );

    a_eng_forced_on :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(eng_gated[e] && (test_mode_i || cg_dis_i)))
    else $error("%m: engine %0d gated in test mode or with CTRL.CG_DIS set", e);
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    a_lane_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(lane_gated[l] && dist_lane_valid[l]))
    else $error("%m: lane %0d sent a vector while its clock is off", l);

    a_lane_holding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(lane_gated[l] && ((lane_vecs_q[l] != 0) || lane_rob_valid[l])))
    else $error("%m: lane %0d holds %0d vectors while its clock is off", l, lane_vecs_q[l]);

    a_lane_forced_on :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(lane_gated[l] && (test_mode_i || cg_dis_i)))
    else $error("%m: lane %0d gated in test mode or with CTRL.CG_DIS set", l);
  end

endmodule

bind vtm_top vtm_top_cg_chk #(
    .NUM_QR   (NUM_QR),
    .NUM_LANES(NUM_LANES)
) u_vtm_top_cg_chk (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .test_mode_i    (test_mode_i),
    .cg_dis_i       (regs_cg_dis),
    .eng_gated      (eng_gated),
    .lane_gated     (lane_gated),
    .tb_qr_valid    (tb_qr_valid),
    .tb_qr_ready    (tb_qr_ready),
    .tb_qr_data     (tb_qr_data),
    .tb_rep_valid   (tb_rep_valid),
    .tb_rep_ready   (tb_rep_ready),
    .qr_dist_valid  (qr_dist_valid),
    .qr_dist_ready  (qr_dist_ready),
    .qr_dist_data   (qr_dist_data),
    .qr_rep_valid   (qr_rep_valid),
    .rep_dist_valid (rep_dist_valid),
    .rep_dist_ready (rep_dist_ready),
    .dist_lane_valid(dist_lane_valid),
    .lane_rob_valid (lane_rob_valid),
    .lane_rob_ready (lane_rob_ready)
);
