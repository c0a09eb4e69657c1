// vtm_dbg_evt: counter events of the debug unit, from the handshakes between the units.
// Function: tracks the read bursts and write bursts outstanding on AXI, the tiles held by each
//   tile buffer and QR engine, the y vectors held by each rotation replay and the vectors held
//   by each lane (taken minus delivered, from the valid/ready and credit handshakes of evt_i),
//   and forms each counter's increment of the cycle (specification, chapter "Registers",
//   section "Performance counters"): a condition is 1 or 0, the lanes' dp_used and
//   relaxed_fills are added per delivered vector. The gated-cycle counters of engines and lanes
//   and the rings' throttled counters count the levels that vtm_top gathers.
// Latency: inc_o is registered: the increment of the conditions of cycle t is presented in
//   cycle t + 1 (the same delay for every counter, so a freeze is a consistent snapshot).
// Handshakes: none; every input is observed, nothing is driven back.
module vtm_dbg_evt
  import vtm_pkg::*;
  import vtm_dbg_pkg::*;
#(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned NUM_RINGS = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Observed handshakes and status (the entries of engines and lanes that are not built are
    // 0 and not read)
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_dbg_evt_t                              evt_i,
    // verilator lint_on UNUSEDSIGNAL
    // Increments, registered
    output logic         [CNT_NUM-1:0][CNT_INC_W-1:0] inc_o
);

  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_dbg_evt: NUM_QR must be 1..QR_LIMIT");
  end
  if (NUM_LANES < 1 || NUM_LANES > LANES_LIMIT) begin : gen_lane_check
    $error("vtm_dbg_evt: NUM_LANES must be 1..LANES_LIMIT");
  end
  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_dbg_evt: NUM_RINGS must be 1..RINGS_LIMIT");
  end

  localparam int unsigned RdOutW = $clog2(AXI_RD_IDS + 1);
  localparam int unsigned WrOutW = $clog2(AXI_WR_IDS + 1);
  localparam int unsigned TileOccW = 6;  // tiles in a tile buffer or engine, far below 63
  localparam int unsigned LaneOccW = 8;  // vectors in a lane, far below 255
  localparam logic [RdOutW-1:0] RdAll = RdOutW'(AXI_RD_IDS);
  localparam logic [WrOutW-1:0] WrAll = WrOutW'(AXI_WR_IDS);
  // y vectors in a replay: at most its latency plus its input register and output buffer.
  localparam int unsigned RepHeldW = $clog2(vtm_rep_pkg::rep_latency() + 8);
  localparam logic [RepHeldW-1:0] RepHeldOne = 1;

  // ---------------------------------------------------------------------------------------------
  // Handshakes of this cycle.
  // ---------------------------------------------------------------------------------------------
  logic                 ar_take;
  logic                 r_take;
  logic                 r_last_take;
  logic                 aw_take;
  logic                 w_take;
  logic                 b_take;
  logic [   NUM_QR-1:0] cmd_take;
  logic [   NUM_QR-1:0] el_take;
  logic [   NUM_QR-1:0] qr_in_tile;
  logic [   NUM_QR-1:0] tb_out_tile;
  logic [   NUM_QR-1:0] tb_y_out_tile;  // a TILE_Y tile left through the replay port
  logic [   NUM_QR-1:0] tb_y_offered;
  logic [   NUM_QR-1:0] rep_in_take;  // y vector from the tile buffer into the replay
  logic [   NUM_QR-1:0] rep_out_take;  // z vector from the replay to the distributor
  logic [   NUM_QR-1:0] rep_starved;
  logic [   NUM_QR-1:0] rep_blocked;
  logic [   NUM_QR-1:0] qr_dir_blocked;
  logic [   NUM_QR-1:0] qr_out_take;
  logic [   NUM_QR-1:0] qr_out_tile;
  logic [NUM_LANES-1:0] lane_in_take;
  logic [NUM_LANES-1:0] lane_out_take;

  assign ar_take     = evt_i.m_axi_arvalid & evt_i.m_axi_arready;
  assign r_take      = evt_i.m_axi_rvalid & evt_i.m_axi_rready;
  assign r_last_take = r_take & evt_i.m_axi_rlast;
  assign aw_take     = evt_i.m_axi_awvalid & evt_i.m_axi_awready;
  assign w_take      = evt_i.m_axi_wvalid & evt_i.m_axi_wready;
  assign b_take      = evt_i.m_axi_bvalid & evt_i.m_axi_bready;

  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      cmd_take[e]       = evt_i.eng[e].jm_tb_cmd_valid & evt_i.eng[e].jm_tb_cmd_ready;
      el_take[e]        = evt_i.eng[e].tb_qr_valid & evt_i.eng[e].tb_qr_ready;
      qr_in_tile[e]     = el_take[e] & evt_i.eng[e].tb_qr_first;
      tb_out_tile[e]    = el_take[e] & evt_i.eng[e].tb_qr_last;
      rep_in_take[e]    = evt_i.eng[e].tb_rep_valid & evt_i.eng[e].tb_rep_ready;
      tb_y_out_tile[e]  = rep_in_take[e] & evt_i.eng[e].tb_rep_last;
      tb_y_offered[e]   = evt_i.eng[e].tb_rep_valid;
      rep_out_take[e]   = evt_i.eng[e].rep_dist_valid & evt_i.eng[e].rep_dist_ready;
      rep_starved[e]    = evt_i.eng[e].tb_rep_ready & ~evt_i.eng[e].tb_rep_valid;
      rep_blocked[e]    = evt_i.eng[e].rep_dist_valid & ~evt_i.eng[e].rep_dist_ready;
      qr_dir_blocked[e] = evt_i.eng[e].qr_rep_valid & ~evt_i.eng[e].qr_rep_ready;
      qr_out_take[e]    = evt_i.eng[e].qr_dist_valid & evt_i.eng[e].qr_dist_ready;
      qr_out_tile[e]    = qr_out_take[e] & evt_i.eng[e].qr_dist_last;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_in_take[l]  = evt_i.lane[l].dist_lane_valid;
      lane_out_take[l] = evt_i.lane[l].lane_rob_valid & evt_i.lane[l].lane_rob_ready;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Occupancy: taken minus delivered.
  // ---------------------------------------------------------------------------------------------
  logic [   RdOutW-1:0]               rd_out_q;
  logic [   WrOutW-1:0]               wr_out_q;
  logic [   NUM_QR-1:0][TileOccW-1:0] tb_occ_q;
  logic [   NUM_QR-1:0][TileOccW-1:0] qr_occ_q;
  logic [   NUM_QR-1:0][RepHeldW-1:0] rep_held_q;
  logic [NUM_LANES-1:0][LaneOccW-1:0] lane_occ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
    end else begin
      rd_out_q <= rd_out_q + RdOutW'(ar_take) - RdOutW'(r_last_take);
      wr_out_q <= wr_out_q + WrOutW'(aw_take) - WrOutW'(b_take);
    end
  end

  for (genvar e = 0; e < NUM_QR; e++) begin : gen_engine_occ
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tb_occ_q[e] <= '0;
        qr_occ_q[e] <= '0;
      end else begin
        // A TILE_H tile leaves through the QR port, a TILE_Y tile through the replay port; both
        // can leave in one cycle.
        tb_occ_q[e] <= tb_occ_q[e] + TileOccW'(cmd_take[e]) - TileOccW'(tb_out_tile[e]) -
            TileOccW'(tb_y_out_tile[e]);
        qr_occ_q[e] <= qr_occ_q[e] + TileOccW'(qr_in_tile[e]) - TileOccW'(qr_out_tile[e]);
      end
    end

    // A y vector is held by the replay from its transfer from the tile buffer to the transfer
    // of its z vector to the distributor.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rep_held_q[e] <= '0;
      end else if (rep_in_take[e] != rep_out_take[e]) begin
        rep_held_q[e] <= rep_in_take[e] ? rep_held_q[e] + RepHeldOne : rep_held_q[e] - RepHeldOne;
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_occ
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_occ_q[l] <= '0;
      end else begin
        lane_occ_q[l] <= lane_occ_q[l] + LaneOccW'(lane_in_take[l]) - LaneOccW'(lane_out_take[l]);
      end
    end
  end

  // Busy levels (also observed by the bound checker).
  logic [   NUM_QR-1:0] tb_busy_v;
  logic [   NUM_QR-1:0] qr_busy_v;
  logic [   NUM_QR-1:0] rep_busy_v;
  logic [NUM_LANES-1:0] lane_busy_v;

  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      tb_busy_v[e]  = (tb_occ_q[e] != '0);
      qr_busy_v[e]  = (qr_occ_q[e] != '0);
      rep_busy_v[e] = (rep_held_q[e] != '0);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_busy_v[l] = (lane_occ_q[l] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Increments.
  // ---------------------------------------------------------------------------------------------
  logic [CNT_NUM-1:0][CNT_INC_W-1:0] inc_d;

  // A condition as an increment of one.
  function automatic logic [CNT_INC_W-1:0] cond(logic c);
    return {{(CNT_INC_W - 1) {1'b0}}, c};
  endfunction
  logic [CNT_NUM-1:0][CNT_INC_W-1:0] inc_q;

  always_comb begin
    inc_d                     = '0;
    inc_d[CNT_CYCLES]         = cond(1'b1);
    inc_d[CNT_RD_BEATS]       = cond(r_take);
    inc_d[CNT_WR_BEATS]       = cond(w_take);
    inc_d[CNT_RD_BUSY]        = cond((rd_out_q != '0) | evt_i.m_axi_arvalid);
    inc_d[CNT_RD_NO_ID]       = cond(rd_out_q == RdAll);
    inc_d[CNT_RD_AR_STALL]    = cond(evt_i.m_axi_arvalid & ~evt_i.m_axi_arready);
    inc_d[CNT_WR_BUSY]        = cond((wr_out_q != '0) | evt_i.m_axi_awvalid | evt_i.m_axi_wvalid);
    inc_d[CNT_WR_NO_ID]       = cond(wr_out_q == WrAll);
    inc_d[CNT_WR_AW_STALL]    = cond(evt_i.m_axi_awvalid & ~evt_i.m_axi_awready);
    inc_d[CNT_WR_W_STALL]     = cond(evt_i.m_axi_wvalid & ~evt_i.m_axi_wready);
    inc_d[CNT_DIST_BUSY]      = cond(lane_in_take != '0);
    inc_d[CNT_DIST_NO_CREDIT] = cond(evt_i.dist_no_credit);
    inc_d[CNT_DIST_NO_SLOT]   = cond(evt_i.dist_no_slot);
    inc_d[CNT_JM_TILES]       = cond(cmd_take != '0);
    inc_d[CNT_JM_DESCS]       = cond(evt_i.desc_last);
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      int unsigned b;
      logic        tb_busy;
      b = CNT_ENGINE_BASE + CNT_ENGINE_STRIDE * e;
      tb_busy = tb_busy_v[e];
      inc_d[b+CNT_E_TB_BUSY] = cond(tb_busy);
      inc_d[b+CNT_E_TB_STARVED] = cond(tb_busy & ~evt_i.eng[e].tb_qr_valid & ~tb_y_offered[e]);
      inc_d[b+CNT_E_QR_BUSY] = cond(qr_busy_v[e]);
      inc_d[b+CNT_E_QR_STARVED] =
          cond(tb_busy & evt_i.eng[e].tb_qr_ready & ~evt_i.eng[e].tb_qr_valid);
      inc_d[b+CNT_E_QR_BLK_DIST] = cond(evt_i.eng[e].qr_dist_valid & ~evt_i.eng[e].qr_dist_ready);
      inc_d[b+CNT_E_QR_BLK_DIR] = cond(qr_dir_blocked[e]);
      inc_d[b+CNT_E_REP_BUSY] = cond(rep_busy_v[e]);
      inc_d[b+CNT_E_REP_STARVED] = cond(rep_starved[e]);
      inc_d[b+CNT_E_REP_BLOCKED] = cond(rep_blocked[e]);
      inc_d[b+CNT_E_QR_TILES] = cond(qr_out_tile[e]);
      inc_d[b+CNT_E_GATED] = cond(evt_i.eng[e].gated);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      int unsigned b;
      b                      = CNT_LANE_BASE + CNT_LANE_STRIDE * l;
      inc_d[b+CNT_L_BUSY]    = cond(lane_busy_v[l]);
      inc_d[b+CNT_L_STARVED] = cond(evt_i.lane[l].starved);
      inc_d[b+CNT_L_BLOCKED] = cond(evt_i.lane[l].lane_rob_valid & ~evt_i.lane[l].lane_rob_ready);
      inc_d[b+CNT_L_DP_HOLD] = cond(evt_i.lane[l].dp_hold);
      inc_d[b+CNT_L_VECTORS] = cond(lane_out_take[l]);
      inc_d[b+CNT_L_DP_USED] = lane_out_take[l] ? evt_i.lane[l].dp_used : '0;
      inc_d[b+CNT_L_RELAXED] = lane_out_take[l] ? evt_i.lane[l].relaxed_fills : '0;
      inc_d[b+CNT_L_GATED]   = cond(evt_i.lane[l].gated);
    end
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      inc_d[CNT_RING_BASE+CNT_RING_STRIDE*r+CNT_R_THROTTLED] = cond(evt_i.throttled[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc_d;
    end
  end

  assign inc_o = inc_q;

endmodule
