// dbg_evt_model: reference model of the debug unit's counter events, written from the register
//   map (doc/registers.rst, "Performance counters", the counter index tables) and the counter
//   events section of doc/units/vtm_dbg.rst; indices, the 16 read and 8 write IDs and every
//   condition are typed in from those tables.
// Function: one call of step() per core cycle with the observed handshakes of that cycle. It
//   forms each mapped counter's increment of the cycle (a condition 1 or 0, the lanes' dp_used
//   and relaxed_fills per delivered vector) from the handshakes and from the occupancy before
//   the cycle's handshakes (read and write bursts outstanding, tiles held by each tile buffer
//   and each QR engine, y vectors held by each replay, vectors held by each lane), keeps it as
//   the increment expected in the next cycle (the unit registers it), then applies the cycle's
//   handshakes to the occupancy. A holding counts from the cycle after the transfer that starts
//   it up to and including the cycle of the transfer that ends it. Unmapped indices (15, engine
//   offsets 11 - 15, counters of engines, lanes and rings not built) have no counter and are not
//   compared.
// Included in tb_dbg_evt (module scope: NUM_QR, NUM_LANES, NUM_RINGS, the port types).
class dbg_evt_model;
  localparam int unsigned NIdx = 88;
  localparam int unsigned RdIds = 16;
  localparam int unsigned WrIds = 8;

  // Occupancy.
  int unsigned rd_out, wr_out;
  int unsigned tb_occ[NUM_QR];
  int unsigned qr_occ[NUM_QR];
  int unsigned rep_held[NUM_QR];
  int unsigned lane_occ[NUM_LANES];
  // Increment expected in this cycle, and which indices are compared.
  int unsigned exp_inc[NIdx];
  bit mapped[NIdx];
  // Coverage of the run: per index, cycles with an expected increment above 0 and equal to 0.
  longint unsigned n_nonzero[NIdx];
  longint unsigned n_zero[NIdx];
  int unsigned max_inc[NIdx];

  function new();
    for (int unsigned i = 0; i < NIdx; i++) begin
      mapped[i] = 0;
      n_nonzero[i] = 0;
      n_zero[i] = 0;
      max_inc[i] = 0;
    end
    for (int unsigned i = 0; i <= 14; i++) mapped[i] = 1;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      for (int unsigned n = 0; n <= 10; n++) mapped[16+16*e+n] = 1;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned n = 0; n <= 7; n++) mapped[48+8*l+n] = 1;
    end
    for (int unsigned r = 0; r < NUM_RINGS; r++) mapped[80+r] = 1;
    reset();
  endfunction

  function void reset();
    rd_out = 0;
    wr_out = 0;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      tb_occ[e]   = 0;
      qr_occ[e]   = 0;
      rep_held[e] = 0;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) lane_occ[l] = 0;
    for (int unsigned i = 0; i < NIdx; i++) exp_inc[i] = 0;
  endfunction

  function void step(vtm_dbg_evt_t ev);
    int unsigned inc[NIdx];
    bit ar_t, r_t, aw_t, w_t, b_t;
    int unsigned dist_n, cmd_n;
    for (int unsigned i = 0; i < NIdx; i++) inc[i] = 0;
    ar_t = ev.m_axi_arvalid && ev.m_axi_arready;
    r_t = ev.m_axi_rvalid && ev.m_axi_rready;
    aw_t = ev.m_axi_awvalid && ev.m_axi_awready;
    w_t = ev.m_axi_wvalid && ev.m_axi_wready;
    b_t = ev.m_axi_bvalid && ev.m_axi_bready;
    dist_n = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) dist_n += ev.lane[l].dist_lane_valid;
    cmd_n = 0;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      cmd_n += ev.eng[e].jm_tb_cmd_valid && ev.eng[e].jm_tb_cmd_ready;
    end
    // Global counters.
    inc[0]  = 1;
    inc[1]  = r_t;
    inc[2]  = w_t;
    inc[3]  = (rd_out > 0) || ev.m_axi_arvalid;
    inc[4]  = (rd_out == RdIds);
    inc[5]  = ev.m_axi_arvalid && !ev.m_axi_arready;
    inc[6]  = (wr_out > 0) || ev.m_axi_awvalid || ev.m_axi_wvalid;
    inc[7]  = (wr_out == WrIds);
    inc[8]  = ev.m_axi_awvalid && !ev.m_axi_awready;
    inc[9]  = ev.m_axi_wvalid && !ev.m_axi_wready;
    inc[10] = dist_n;
    inc[11] = ev.dist_no_credit;
    inc[12] = ev.dist_no_slot;
    inc[13] = cmd_n;
    inc[14] = ev.desc_last;
    // Engines: index 16 + 16 * e + n.
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      int unsigned b = 16 + 16 * e;
      vtm_dbg_eng_evt_t g = ev.eng[e];
      bit tb_busy = (tb_occ[e] > 0);
      inc[b+0]  = tb_busy;
      inc[b+1]  = tb_busy && !g.tb_qr_valid && !g.tb_rep_valid;
      inc[b+2]  = (qr_occ[e] > 0);
      inc[b+3]  = tb_busy && g.tb_qr_ready && !g.tb_qr_valid;
      inc[b+4]  = g.qr_dist_valid && !g.qr_dist_ready;
      inc[b+5]  = g.qr_rep_valid && !g.qr_rep_ready;
      inc[b+6]  = (rep_held[e] > 0);
      inc[b+7]  = g.tb_rep_ready && !g.tb_rep_valid;
      inc[b+8]  = g.rep_dist_valid && !g.rep_dist_ready;
      inc[b+9]  = g.qr_dist_valid && g.qr_dist_ready && g.qr_dist_last;
      inc[b+10] = g.gated;
    end
    // Lanes: index 48 + 8 * l + n.
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      int unsigned b = 48 + 8 * l;
      vtm_dbg_lane_evt_t g = ev.lane[l];
      bit take = g.lane_rob_valid && g.lane_rob_ready;
      inc[b+0] = (lane_occ[l] > 0);
      inc[b+1] = g.starved;
      inc[b+2] = g.lane_rob_valid && !g.lane_rob_ready;
      inc[b+3] = g.dp_hold;
      inc[b+4] = take;
      inc[b+5] = take ? g.dp_used : 0;
      inc[b+6] = take ? g.relaxed_fills : 0;
      inc[b+7] = g.gated;
    end
    // Rings: index 80 + r.
    for (int unsigned r = 0; r < NUM_RINGS; r++) inc[80+r] = ev.throttled[r];
    for (int unsigned i = 0; i < NIdx; i++) begin
      exp_inc[i] = inc[i];
      if (!mapped[i]) continue;
      if (inc[i] != 0) n_nonzero[i]++;
      else n_zero[i]++;
      if (inc[i] > max_inc[i]) max_inc[i] = inc[i];
    end
    // Occupancy after the cycle's transfers.
    rd_out = rd_out + ar_t - (r_t && ev.m_axi_rlast);
    wr_out = wr_out + aw_t - b_t;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      vtm_dbg_eng_evt_t g = ev.eng[e];
      bit qr_el = g.tb_qr_valid && g.tb_qr_ready;
      bit y_t = g.tb_rep_valid && g.tb_rep_ready;
      bit z_t = g.rep_dist_valid && g.rep_dist_ready;
      tb_occ[e] = tb_occ[e] + (g.jm_tb_cmd_valid && g.jm_tb_cmd_ready) - (qr_el && g.tb_qr_last) -
          (y_t && g.tb_rep_last);
      qr_occ[e] = qr_occ[e] + (qr_el && g.tb_qr_first) -
          (g.qr_dist_valid && g.qr_dist_ready && g.qr_dist_last);
      rep_held[e] = rep_held[e] + y_t - z_t;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_occ[l] = lane_occ[l] + ev.lane[l].dist_lane_valid -
          (ev.lane[l].lane_rob_valid && ev.lane[l].lane_rob_ready);
    end
  endfunction
endclass
