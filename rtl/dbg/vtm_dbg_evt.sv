// vtm_dbg_evt: counter events of the debug unit, from the handshakes between the units.
// Function: tracks the read bursts and write bursts outstanding on AXI, the tiles held by each
//   tile buffer and QR engine and the vectors held by each lane (taken minus delivered, from
//   the valid/ready and credit handshakes), and forms each counter's increment of the cycle
//   (specification, chapter "Registers", section "Performance counters"): a condition is 1 or
//   0, the lanes' dp_used and relaxed_fills are added per delivered vector.
// Latency: inc_o is registered: the increment of the conditions of cycle t is presented in
//   cycle t + 1 (the same delay for every counter, so a freeze is a consistent snapshot).
// Handshakes: none; every input is observed, nothing is driven back.
module vtm_dbg_evt
  import vtm_pkg::*;
  import vtm_dbg_pkg::*;
#(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // AXI handshakes
    input  logic                                        m_axi_arvalid_i,
    input  logic                                        m_axi_arready_i,
    input  logic                                        m_axi_rvalid_i,
    input  logic                                        m_axi_rready_i,
    input  logic                                        m_axi_rlast_i,
    input  logic                                        m_axi_awvalid_i,
    input  logic                                        m_axi_awready_i,
    input  logic                                        m_axi_wvalid_i,
    input  logic                                        m_axi_wready_i,
    input  logic                                        m_axi_bvalid_i,
    input  logic                                        m_axi_bready_i,
    // Job manager: descriptor beats, tile commands
    input  logic                                        desc_last_i,
    input  logic         [   NUM_QR-1:0]                jm_tb_cmd_valid_i,
    input  logic         [   NUM_QR-1:0]                jm_tb_cmd_ready_i,
    // Tile buffers to QR engines
    input  logic         [   NUM_QR-1:0]                tb_qr_valid_i,
    input  logic         [   NUM_QR-1:0]                tb_qr_ready_i,
    input  logic         [   NUM_QR-1:0]                tb_qr_first_i,
    input  logic         [   NUM_QR-1:0]                tb_qr_last_i,
    // QR engines to the distributor; rotation replay status
    input  logic         [   NUM_QR-1:0]                qr_dist_valid_i,
    input  logic         [   NUM_QR-1:0]                qr_dist_ready_i,
    input  logic         [   NUM_QR-1:0]                qr_dist_last_i,
    input  vtm_rep_dbg_t [   NUM_QR-1:0]                rep_dbg_i,
    // Distributor to lanes, and its stall status
    input  logic         [NUM_LANES-1:0]                dist_lane_valid_i,
    input  logic                                        dist_dbg_no_credit_i,
    input  logic                                        dist_dbg_no_slot_i,
    // Lanes to the output reorder, and their status
    input  logic         [NUM_LANES-1:0]                lane_rob_valid_i,
    input  logic         [NUM_LANES-1:0]                lane_rob_ready_i,
    input  logic         [NUM_LANES-1:0][ DP_CNT_W-1:0] lane_dp_used_i,
    input  logic         [NUM_LANES-1:0][ DP_CNT_W-1:0] lane_relaxed_i,
    input  logic         [NUM_LANES-1:0]                lane_dbg_starved_i,
    input  logic         [NUM_LANES-1:0]                lane_dbg_dp_hold_i,
    // Increments, registered
    output logic         [  CNT_NUM-1:0][CNT_INC_W-1:0] inc_o
);

  localparam int unsigned RdOutW = $clog2(AXI_RD_IDS + 1);
  localparam int unsigned WrOutW = $clog2(AXI_WR_IDS + 1);
  localparam int unsigned TileOccW = 6;  // tiles in a tile buffer or engine, far below 63
  localparam int unsigned LaneOccW = 8;  // vectors in a lane, far below 255
  localparam logic [RdOutW-1:0] RdAll = RdOutW'(AXI_RD_IDS);
  localparam logic [WrOutW-1:0] WrAll = WrOutW'(AXI_WR_IDS);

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
  logic [   NUM_QR-1:0] qr_out_take;
  logic [   NUM_QR-1:0] qr_out_tile;
  logic [NUM_LANES-1:0] lane_out_take;

  assign ar_take     = m_axi_arvalid_i & m_axi_arready_i;
  assign r_take      = m_axi_rvalid_i & m_axi_rready_i;
  assign r_last_take = r_take & m_axi_rlast_i;
  assign aw_take     = m_axi_awvalid_i & m_axi_awready_i;
  assign w_take      = m_axi_wvalid_i & m_axi_wready_i;
  assign b_take      = m_axi_bvalid_i & m_axi_bready_i;
  assign cmd_take    = jm_tb_cmd_valid_i & jm_tb_cmd_ready_i;
  assign el_take     = tb_qr_valid_i & tb_qr_ready_i;
  assign qr_in_tile  = el_take & tb_qr_first_i;
  assign tb_out_tile = el_take & tb_qr_last_i;
  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      tb_y_out_tile[e] = rep_dbg_i[e].y_tile_out;
      tb_y_offered[e]  = rep_dbg_i[e].y_offered;
    end
  end
  assign qr_out_take   = qr_dist_valid_i & qr_dist_ready_i;
  assign qr_out_tile   = qr_out_take & qr_dist_last_i;
  assign lane_out_take = lane_rob_valid_i & lane_rob_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Occupancy: taken minus delivered.
  // ---------------------------------------------------------------------------------------------
  logic [   RdOutW-1:0]               rd_out_q;
  logic [   WrOutW-1:0]               wr_out_q;
  logic [   NUM_QR-1:0][TileOccW-1:0] tb_occ_q;
  logic [   NUM_QR-1:0][TileOccW-1:0] qr_occ_q;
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
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane_occ
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_occ_q[l] <= '0;
      end else begin
        lane_occ_q[l] <= lane_occ_q[l] + LaneOccW'(dist_lane_valid_i[l]) -
            LaneOccW'(lane_out_take[l]);
      end
    end
  end

  // Busy levels (also observed by the bound checker).
  logic [   NUM_QR-1:0] tb_busy_v;
  logic [   NUM_QR-1:0] qr_busy_v;
  logic [NUM_LANES-1:0] lane_busy_v;

  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      tb_busy_v[e] = (tb_occ_q[e] != '0);
      qr_busy_v[e] = (qr_occ_q[e] != '0);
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
    inc_d[CNT_RD_BUSY]        = cond((rd_out_q != '0) | m_axi_arvalid_i);
    inc_d[CNT_RD_NO_ID]       = cond(rd_out_q == RdAll);
    inc_d[CNT_RD_AR_STALL]    = cond(m_axi_arvalid_i & ~m_axi_arready_i);
    inc_d[CNT_WR_BUSY]        = cond((wr_out_q != '0) | m_axi_awvalid_i | m_axi_wvalid_i);
    inc_d[CNT_WR_NO_ID]       = cond(wr_out_q == WrAll);
    inc_d[CNT_WR_AW_STALL]    = cond(m_axi_awvalid_i & ~m_axi_awready_i);
    inc_d[CNT_WR_W_STALL]     = cond(m_axi_wvalid_i & ~m_axi_wready_i);
    inc_d[CNT_DIST_BUSY]      = cond(dist_lane_valid_i != '0);
    inc_d[CNT_DIST_NO_CREDIT] = cond(dist_dbg_no_credit_i);
    inc_d[CNT_DIST_NO_SLOT]   = cond(dist_dbg_no_slot_i);
    inc_d[CNT_JM_TILES]       = cond(cmd_take != '0);
    inc_d[CNT_JM_DESCS]       = cond(desc_last_i);
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      int unsigned b;
      logic        tb_busy;
      b                          = CNT_ENGINE_BASE + CNT_ENGINE_STRIDE * e;
      tb_busy                    = tb_busy_v[e];
      inc_d[b+CNT_E_TB_BUSY]     = cond(tb_busy);
      inc_d[b+CNT_E_TB_STARVED]  = cond(tb_busy & ~tb_qr_valid_i[e] & ~tb_y_offered[e]);
      inc_d[b+CNT_E_QR_BUSY]     = cond(qr_busy_v[e]);
      inc_d[b+CNT_E_QR_STARVED]  = cond(tb_busy & tb_qr_ready_i[e] & ~tb_qr_valid_i[e]);
      inc_d[b+CNT_E_QR_BLK_DIST] = cond(qr_dist_valid_i[e] & ~qr_dist_ready_i[e]);
      inc_d[b+CNT_E_QR_BLK_DIR]  = cond(rep_dbg_i[e].dir_blocked);
      inc_d[b+CNT_E_REP_BUSY]    = cond(rep_dbg_i[e].busy);
      inc_d[b+CNT_E_REP_STARVED] = cond(rep_dbg_i[e].starved);
      inc_d[b+CNT_E_REP_BLOCKED] = cond(rep_dbg_i[e].blocked);
      inc_d[b+CNT_E_QR_TILES]    = cond(qr_out_tile[e]);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      int unsigned b;
      b                      = CNT_LANE_BASE + CNT_LANE_STRIDE * l;
      inc_d[b+CNT_L_BUSY]    = cond(lane_busy_v[l]);
      inc_d[b+CNT_L_STARVED] = cond(lane_dbg_starved_i[l]);
      inc_d[b+CNT_L_BLOCKED] = cond(lane_rob_valid_i[l] & ~lane_rob_ready_i[l]);
      inc_d[b+CNT_L_DP_HOLD] = cond(lane_dbg_dp_hold_i[l]);
      inc_d[b+CNT_L_VECTORS] = cond(lane_out_take[l]);
      inc_d[b+CNT_L_DP_USED] = lane_out_take[l] ? lane_dp_used_i[l] : '0;
      inc_d[b+CNT_L_RELAXED] = lane_out_take[l] ? lane_relaxed_i[l] : '0;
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
