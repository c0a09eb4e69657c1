// top_dbg_counters: the performance counters against counts the testbench makes itself.
// 1. Reset values 0, PSLVERR on every index not mapped in this configuration.
// 2. CLEAR and RUN, then random jobs on two rings while the memory withholds ARREADY, AWREADY
//    and WREADY often (stalls) and answers late (bursts outstanding); RUN = 0 once the bus is
//    quiet. Counters 1 - 9 equal the testbench's counts of the AXI handshakes over the same
//    window exactly, CYCLES the core cycles between the two CNT_CTRL writes within the
//    crossing's uncertainty; DIST_BUSY, the sum of the lanes' VECTORS, JM_DESCS, JM_TILES and
//    the sum of the engines' QR_TILES equal the vectors, descriptors and tiles submitted; the
//    sums of the lanes' DP_USED and RELAXED equal the sums of the model's per-vector counts;
//    with no TILE_Y tile, the rotation replay's REP_STARVED equals CYCLES and its other counters
//    (5, 6, 8 of each engine) are 0; busy counts bound their parts.
// 3. Freeze: RUN = 0 while a job runs, every counter holds over 2,000 cycles.
// 4. CLEAR alone: every counter and flag reads 0 and stays 0 (RUN = 0).
// 5. Preload CYCLES, RD_BEATS and WR_BEATS near 2^32, run a job: each reads the preload plus the
//    count modulo 2^32, exactly those overflow flags are set, IRQ_STATUS.CNT_OVF is set,
//    irq_cnt_ovf_o stays low while IRQ_ENABLE bit 2 is 0 and rises when it is set; a W1C of one
//    flag clears that flag only; IRQ_STATUS W1C drops the output.
// Per lane: the lane probe (vtm_lane_probe) logs which lane delivered which vector (by its LLR
// address); VECTORS, DP_USED and RELAXED of each lane equal the count of its vectors and the
// sums of the model's per-vector counts of those vectors.
class top_dbg_counters extends top_dbg_base;
  function new(vtm_env env_i);
    super.new("top_dbg_counters", env_i);
    min_jobs = 6;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
    cfg.rd_latency = 30;
    cfg.rd_jitter = 40;
    cfg.wr_latency = 30;
    cfg.wr_jitter = 40;
    cfg.arready_pct = 40;
    cfg.awready_pct = 40;
    cfg.wready_pct = 50;
  endfunction

  // Model sums over the OK jobs of model job ids [j0, j1).
  function void model_sums(int j0, int j1, output longint unsigned vecs, output longint unsigned dp,
                           output longint unsigned rlx);
    int ring, index, status, counted, nt, nr, modu, k, g, count;
    longint desc;
    int r[32];
    int z[8];
    int surv[144];
    int c[2];
    vecs = 0;
    dp   = 0;
    rlx  = 0;
    for (int j = j0; j < j1; j++) begin
      vtm_sys_job_get(j, ring, index, desc, status, counted, nt, nr, modu, k, g, count);
      if (status != ST_OK) continue;
      for (int v = 0; v < count; v++) begin
        if (vtm_sys_vec_detail(j, v, r, z, surv, c) != 0) begin
          vtm_tb_report::error($sformatf("model: no detail of job %0d vector %0d", j, v));
          continue;
        end
        vecs++;
        dp += longint'(c[0]);
        rlx += longint'(c[1]);
      end
    end
  endfunction

  // Per-lane VECTORS, DP_USED and RELAXED against the probe's log of the window's vectors
  // (model jobs [j0, j1)) and the model's per-vector counts.
  function void lane_check(bit [31:0] v[CNT_NUM], int j0, int j1);
    longint unsigned n[LANES_LIMIT];
    longint unsigned dp[LANES_LIMIT];
    longint unsigned rl[LANES_LIMIT];
    longint base;
    int nb;
    int ring, index, status, counted, nt, nr, modu, k, g, count;
    longint desc;
    int r[32];
    int z[8];
    int surv[144];
    int c[2];
    int unsigned l;
    bit found;
    foreach (n[i]) begin
      n[i]  = 0;
      dp[i] = 0;
      rl[i] = 0;
    end
    foreach (vtm_tb_probe_pkg::lane_obs[i]) begin
      l = vtm_tb_probe_pkg::lane_obs[i].lane;
      found = 0;
      for (int j = j0; j < j1 && !found; j++) begin
        vtm_sys_job_get(j, ring, index, desc, status, counted, nt, nr, modu, k, g, count);
        vtm_sys_job_llr_area(j, base, nb);
        if (longint'(vtm_tb_probe_pkg::lane_obs[i].llr_addr) < base ||
            longint'(vtm_tb_probe_pkg::lane_obs[i].llr_addr) >= base + nb)
          continue;
        found = 1;
        if (vtm_sys_vec_detail(
                j,
                int'((longint'(vtm_tb_probe_pkg::lane_obs[i].llr_addr) - base) /
                                      (nt * 2 * (modu + 1))),
                r,
                z,
                surv,
                c
            ) != 0)
          vtm_tb_report::error($sformatf(
                               "model: no detail for lane %0d's vector at 0x%010h",
                               l,
                               vtm_tb_probe_pkg::lane_obs[i].llr_addr
                               ));
        n[l]++;
        dp[l] += longint'(c[0]);
        rl[l] += longint'(c[1]);
      end
      vtm_tb_report::check(found && l < cfg.num_lanes, $sformatf(
                           {
                             "lane probe: lane %0d delivered a vector at 0x%010h ",
                             "of no job of the window"
                           },
                           l,
                           vtm_tb_probe_pkg::lane_obs[i].llr_addr
                           ));
    end
    for (int unsigned q = 0; q < cfg.num_lanes; q++) begin
      vtm_tb_report::check(
          longint'(v[dbg.lane_idx(q, CNT_L_VECTORS)]) == n[q], $sformatf(
          "lane %0d: VECTORS %0d, the probe saw %0d", q, v[dbg.lane_idx(q, CNT_L_VECTORS)], n[q]));
      vtm_tb_report::check(longint'(v[dbg.lane_idx(q, CNT_L_DP_USED)]) == dp[q], $sformatf(
                           "lane %0d: DP_USED %0d, model %0d for its vectors",
                           q,
                           v[dbg.lane_idx(
                               q, CNT_L_DP_USED
                           )],
                           dp[q]
                           ));
      vtm_tb_report::check(longint'(v[dbg.lane_idx(q, CNT_L_RELAXED)]) == rl[q], $sformatf(
                           "lane %0d: RELAXED %0d, model %0d for its vectors",
                           q,
                           v[dbg.lane_idx(
                               q, CNT_L_RELAXED
                           )],
                           rl[q]
                           ));
    end
  endfunction

  virtual task body();
    bit [31:0] v[CNT_NUM];
    bit [31:0] w[CNT_NUM];
    bit [31:0] o[3];
    bit [31:0] st;
    vtm_job jobs[$];
    vtm_job j;
    int j0;
    int j1;
    int unsigned nrings;
    int unsigned n_desc;
    int unsigned n_tiles;
    longint unsigned t_on;
    longint unsigned t_off;
    longint unsigned m_vec;
    longint unsigned m_dp;
    longint unsigned m_rlx;
    longint unsigned sum_vec;
    longint unsigned sum_dp;
    longint unsigned sum_rlx;
    longint unsigned sum_qt;
    bit [31:0] pre[3];
    longint unsigned base[3];
    start_ref();
    // 1. Reset values and the map.
    dbg.cnt_read_all(v);
    for (int unsigned i = 0; i < CNT_NUM; i++)
      vtm_tb_report::check(v[i] == 0, $sformatf("counter %0d reads 0x%08h after reset", i, v[i]));
    env.regs.rd_check(REG_CNT_CTRL, 0, "CNT_CTRL after reset");
    dbg.cnt_read_ovf(o);
    vtm_tb_report::check(o[0] == 0 && o[1] == 0 && o[2] == 0, "CNT_OVF not 0 after reset");
    nrings = (cfg.num_rings > 2) ? 2 : cfg.num_rings;
    for (int r = 0; r < int'(nrings); r++) new_ring(r, 6);
    // 2. One counted window over random jobs.
    wait_axi_quiet();
    dbg.cnt_ctrl(1, 1);
    t_on = env.apb.last_setup_cycle;
    aref.clear();
    aref.on = 1;
    vtm_tb_probe_pkg::lane_obs.delete();
    j0 = vtm_sys_job_num();
    n_desc = 0;
    n_tiles = 0;
    for (int round = 0; round < 2; round++) begin
      for (int r = 0; r < int'(nrings); r++) begin
        jobs.delete();
        for (int n = 0; n < 3; n++) begin
          j = dbg_job(0, 0, -1, 0, 0, drng.range(1, 16));
          n_desc++;
          n_tiles += tiles_of(j);
          jobs.push_back(j);
        end
        env.seq.submit(r, jobs);
      end
      finish_rings((1 << nrings) - 1, 0);
    end
    j1 = vtm_sys_job_num();
    wait_axi_quiet();
    aref.on = 0;
    dbg.cnt_ctrl(0, 0);
    t_off = env.apb.last_setup_cycle;
    dbg.cnt_read_all(v);
    for (int unsigned i = CNT_RD_BEATS; i <= CNT_WR_W_STALL; i++)
      vtm_tb_report::check(longint'(v[i]) == aref.cnt[i], $sformatf(
                           "counter %0d reads %0d, the testbench counted %0d", i, v[i], aref.cnt[i]
                           ));
    vtm_tb_report::check(
        longint'(v[CNT_CYCLES]) + 8 >= t_off - t_on && longint'(v[CNT_CYCLES]) <= t_off - t_on + 8,
        $sformatf(
        "CYCLES reads %0d, %0d core cycles between the CNT_CTRL writes", v[CNT_CYCLES], t_off - t_on
        ));
    vtm_tb_report::check(
        aref.cnt[CNT_RD_AR_STALL] > 0 && aref.cnt[CNT_WR_AW_STALL] > 0 &&
                         aref.cnt[CNT_WR_W_STALL] > 0,
        "the memory forced no AR, AW or W stall");
    model_sums(j0, j1, m_vec, m_dp, m_rlx);
    sum_vec = 0;
    sum_dp  = 0;
    sum_rlx = 0;
    sum_qt  = 0;
    for (int unsigned l = 0; l < cfg.num_lanes; l++) begin
      sum_vec += v[dbg.lane_idx(l, CNT_L_VECTORS)];
      sum_dp += v[dbg.lane_idx(l, CNT_L_DP_USED)];
      sum_rlx += v[dbg.lane_idx(l, CNT_L_RELAXED)];
      vtm_tb_report::check(v[dbg.lane_idx(l, CNT_L_BUSY)] >= v[dbg.lane_idx(l, CNT_L_BLOCKED)],
                           $sformatf("lane %0d: BLOCKED above BUSY", l));
    end
    for (int unsigned e = 0; e < cfg.num_qr; e++) begin
      sum_qt += v[dbg.eng_idx(e, CNT_E_QR_TILES)];
      // Every job here has G <= Y_PER_TILE, so no TILE_Y tile reaches a replay: the replay is
      // ready and offered nothing in every counted cycle (REP_STARVED = CYCLES) and its other
      // counters stay 0.
      for (int unsigned n = CNT_E_QR_BLK_DIR; n <= CNT_E_REP_BLOCKED; n++) begin
        logic [31:0] want;
        logic [31:0] got;
        want = (n == CNT_E_REP_STARVED) ? v[CNT_CYCLES] : 32'd0;
        got  = v[dbg.eng_idx(e, n)];
        vtm_tb_report::check(
            got == want, $sformatf(
            "engine %0d counter %0d (rotation replay) reads %0d, expected %0d", e, n, got, want));
      end
      vtm_tb_report::check(v[dbg.eng_idx(e, CNT_E_TB_BUSY)] >= v[dbg.eng_idx(e, CNT_E_TB_STARVED)],
                           $sformatf("engine %0d: TB_STARVED above TB_BUSY", e));
    end
    vtm_tb_report::check(longint'(v[CNT_DIST_BUSY]) == m_vec, $sformatf(
                         "DIST_BUSY %0d, vectors submitted %0d", v[CNT_DIST_BUSY], m_vec));
    vtm_tb_report::check(sum_vec == m_vec, $sformatf(
                         "lanes' VECTORS sum %0d, vectors submitted %0d", sum_vec, m_vec));
    vtm_tb_report::check(sum_dp == m_dp, $sformatf("lanes' DP_USED sum %0d, model %0d", sum_dp, m_dp
                         ));
    vtm_tb_report::check(sum_rlx == m_rlx, $sformatf(
                         "lanes' RELAXED sum %0d, model %0d", sum_rlx, m_rlx));
    vtm_tb_report::check(v[CNT_JM_DESCS] == n_desc, $sformatf(
                         "JM_DESCS %0d, descriptors submitted %0d", v[CNT_JM_DESCS], n_desc));
    vtm_tb_report::check(v[CNT_JM_TILES] == n_tiles, $sformatf(
                         "JM_TILES %0d, tiles submitted %0d", v[CNT_JM_TILES], n_tiles));
    vtm_tb_report::check(sum_qt == n_tiles, $sformatf(
                         "engines' QR_TILES sum %0d, tiles submitted %0d", sum_qt, n_tiles));
    vtm_tb_report::check(
        v[CNT_RD_BUSY] >= v[CNT_RD_AR_STALL] && v[CNT_WR_BUSY] >= v[CNT_WR_AW_STALL],
        "a stall count above its busy count");
    vtm_tb_report::info($sformatf(
                        {
                          "window: %0d cycles, %0d R beats, %0d W beats, ",
                          "AR/AW/W stalls %0d/%0d/%0d, %0d vectors, DP_USED %0d, RELAXED %0d"
                        },
                        v[CNT_CYCLES],
                        v[CNT_RD_BEATS],
                        v[CNT_WR_BEATS],
                        v[CNT_RD_AR_STALL],
                        v[CNT_WR_AW_STALL],
                        v[CNT_WR_W_STALL],
                        m_vec,
                        m_dp,
                        m_rlx
                        ));
    // 3. Freeze while a job runs.
    dbg.cnt_ctrl(1, 0);
    jobs.delete();
    jobs.push_back(dbg_job(4, 4, -1, 0, 1, 24));
    env.seq.submit(0, jobs);
    env.wait_cycles(300);
    dbg.cnt_ctrl(0, 0);
    dbg.cnt_read_all(v);
    env.wait_cycles(2000);
    dbg.cnt_read_all(w);
    for (int unsigned i = 0; i < CNT_NUM; i++)
      vtm_tb_report::check(v[i] == w[i], $sformatf(
                           "counter %0d changed from %0d to %0d with RUN = 0", i, v[i], w[i]));
    finish_rings(1, 0);
    // 4. CLEAR alone.
    dbg.cnt_ctrl(0, 1);
    dbg.cnt_read_all(v);
    dbg.cnt_read_ovf(o);
    for (int unsigned i = 0; i < CNT_NUM; i++)
      vtm_tb_report::check(v[i] == 0, $sformatf("counter %0d reads %0d after CLEAR", i, v[i]));
    vtm_tb_report::check(o[0] == 0 && o[1] == 0 && o[2] == 0, "CNT_OVF not 0 after CLEAR");
    // 5. Preload near 2^32 and overflow.
    env.regs.set_irq_enable(4'b0000);
    wait_axi_quiet();
    pre[0] = 32'hFFFF_FF00;
    pre[1] = 32'hFFFF_FFFF - 32'(drng.range(0, 7));
    pre[2] = 32'hFFFF_FFFF - 32'(drng.range(0, 2));
    for (int i = 0; i < 3; i++) env.regs.wr(dbg.cnt_addr(i), pre[i]);
    for (int i = 0; i < 3; i++) env.regs.rd_check(dbg.cnt_addr(i), pre[i], "preloaded counter");
    aref.clear();
    aref.on = 1;
    dbg.cnt_ctrl(1, 0);
    t_on = env.apb.last_setup_cycle;
    jobs.delete();
    jobs.push_back(dbg_job(2, 2, MOD_QAM16, 0, 2, 8));
    env.seq.submit(0, jobs);
    env.regs.wait_rings(1, 0, 400_000);
    wait_axi_quiet();
    aref.on = 0;
    dbg.cnt_ctrl(0, 0);
    t_off = env.apb.last_setup_cycle;
    for (int i = 1; i < 3; i++)
      env.regs.rd_check(dbg.cnt_addr(i), pre[i] + 32'(aref.cnt[i]), "counter after overflow");
    env.regs.rd(dbg.cnt_addr(0), st);
    vtm_tb_report::check(
        st + 8 >= 32'(pre[0] + 32'(t_off - t_on)) && st <= 32'(pre[0] + 32'(t_off - t_on + 8)),
        $sformatf(
        "CYCLES after overflow 0x%08h, expected about 0x%08h", st, 32'(pre[0] + 32'(t_off - t_on))
        ));
    dbg.cnt_read_ovf(o);
    vtm_tb_report::check(o[0] == 32'h7 && o[1] == 0 && o[2] == 0, $sformatf(
                         "CNT_OVF %08h %08h %08h, expected counters 0 - 2 only", o[2], o[1], o[0]));
    env.regs.rd(REG_IRQ_STATUS, st);
    vtm_tb_report::check(st[IRQ_CNT_OVF], "IRQ_STATUS.CNT_OVF not set by the overflows");
    vtm_tb_report::check(env.irqmon.n_ovf_rise == 0, "irq_cnt_ovf_o rose while not enabled");
    env.regs.set_irq_enable(4'b0100);
    env.wait_cycles(8);
    vtm_tb_report::check(env.irqmon.ovf_q, "irq_cnt_ovf_o low with CNT_OVF status and enable");
    env.regs.wr(REG_CNT_OVF0, 32'h2);
    dbg.cnt_read_ovf(o);
    vtm_tb_report::check(o[0] == 32'h5, $sformatf("CNT_OVF0 0x%08h after W1C of bit 1", o[0]));
    env.regs.wr(REG_CNT_OVF0, 32'h5);
    env.regs.wr(REG_IRQ_STATUS, 32'h1 << IRQ_CNT_OVF);
    env.wait_cycles(8);
    vtm_tb_report::check(!env.irqmon.ovf_q, "irq_cnt_ovf_o high after IRQ_STATUS.CNT_OVF W1C");
    env.regs.rd(REG_IRQ_STATUS, st);
    vtm_tb_report::check(!st[IRQ_CNT_OVF], "IRQ_STATUS.CNT_OVF set after W1C");
    dbg.cnt_read_ovf(o);
    vtm_tb_report::check(o[0] == 0, $sformatf("CNT_OVF0 0x%08h after W1C of all", o[0]));
    env.regs.set_irq_enable(4'b0000);
    env.sb.dbg_irq_allow = 2'b01;
    finish_rings((1 << nrings) - 1, 0);
  endtask
endclass
