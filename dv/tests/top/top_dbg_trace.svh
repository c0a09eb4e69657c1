// top_dbg_trace: trace contents against the testbench's own event log (top_dbg_base): for each
// job it submitted DESC, START (argument: a context of its ring), TILE and QR_DONE of every
// tile (argument: the tile's first vector index, one engine), DONE (ST_OK); the STATE change of
// each ring it enabled. Every entry read out must be one of those events, each taken once, in
// time order within the arbiter's bound (an entry at most NCLS - 1 cycles older than the one
// before it), in job order; events not found must be those TRACE_DROPPED counts.
// 1. Stop mode, default filter, jobs on two rings: every event recorded or counted dropped;
//    TRACE_COUNT, TRACE_WPTR and TRACE_STATUS against the entries read.
// 2. Filter: kinds TILE, DONE and STATE of ring 1 only: only those entries, all of them.
// 3. Stop when full: more events than TRACE_DEPTH, from one job of one-vector tiles on every
//    ring at once (one round of jobs as long as the fill needs); COUNT = DEPTH, FULL, not WRAPPED,
//    WPTR 0, IRQ_STATUS.TRACE_FULL and irq_trace_full_o (enabled) once; later events write
//    nothing; events made minus entries at least TRACE_DROPPED (the register chapter does not
//    count the events a full trace refuses).
// 4. Wrap: the same traffic; WRAPPED, COUNT = DEPTH, WPTR = (events made - TRACE_DROPPED)
//    modulo DEPTH (exact: in wrap mode every event that passes the filter is written or
//    dropped), IRQ_STATUS.TRACE_FULL and irq_trace_full_o once.
// 5. A burst below the depth: one-vector tiles of every ring at once (TILE, QR_DONE, START and
//    END events close together): recorded plus dropped equals the events made (exact).
// No traffic of this test has overflowed the event queue (TRACE_DROPPED stayed 0 in every run
// of both configurations, also in the fills of 3 and 4 from every ring at once), so the
// dropped-event counts are checked at 0 only.
// The trace is read out with back-to-back APB reads (vtm_dbg_regs). ERROR, ABORT and
// descriptor-error events are checked by top_dbg_trace_err.
class top_dbg_trace extends top_dbg_base;
  function new(vtm_env env_i);
    super.new("top_dbg_trace", env_i);
    min_jobs = 10;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 6_000_000;
  endfunction

  task trace_start(bit wrap, bit [31:0] filter);
    env.regs.wr(REG_TRACE_FILTER, filter);
    env.regs.wr(REG_TRACE_CTRL, {29'b0, 1'b1, wrap, 1'b1});
    exp_log.delete();
  endtask

  // One job per ring in mask (G vectors per tile), each as long as the events still missing to
  // n_events need (at most n_max vectors), in rounds until at least n_events events are
  // logged; waits for their completion. All rings at once make a burst of events.
  task traffic(bit [RINGS_LIMIT-1:0] mask, int unsigned n_events, int unsigned g,
               int unsigned n_max);
    vtm_job jobs[$];
    int unsigned nr;
    int unsigned per;
    int unsigned tiles;
    int unsigned v;
    nr = 0;
    for (int r = 0; r < int'(cfg.num_rings); r++) if (mask[r]) nr++;
    while (exp_log.size() < n_events) begin
      // A job of T tiles makes 3 + 2 T events (DESC, START, TILE and QR_DONE per tile, DONE).
      per   = (n_events - exp_log.size() + nr - 1) / nr;
      tiles = (per > 5) ? (per - 3 + 1) / 2 : 1;
      v     = tiles * g;
      if (v > n_max) v = n_max;
      for (int r = 0; r < int'(cfg.num_rings); r++) begin
        if (!mask[r]) continue;
        jobs.delete();
        jobs.push_back(dbg_job(1, 1, MOD_QPSK, 1, g, v));
        submit_logged(r, jobs);
      end
      env.regs.wait_rings(mask, 0, 1_000_000);
    end
  endtask

  function void ts_bound(vtm_trc_entry_t ent[$], longint unsigned t_clear, string what);
    foreach (ent[i])
    vtm_tb_report::check(longint'(ent[i].ts) <= env.ctl.cycle - t_clear, $sformatf(
                         "%s: entry %0d timestamp %0d after the read-out (%0d cycles since CLEAR)",
                         what,
                         i,
                         ent[i].ts,
                         env.ctl.cycle - t_clear
                         ));
  endfunction

  virtual task body();
    vtm_trc_entry_t ent[$];
    bit [31:0] status;
    bit [31:0] count;
    bit [31:0] wptr;
    bit [31:0] dropped;
    bit [31:0] st;
    bit [31:0] filt;
    bit [31:0] v;
    vtm_job jobs[$];
    int unsigned lost;
    int unsigned nrings;
    int unsigned depth;
    longint unsigned t_clear;
    longint unsigned rises;
    bit [RINGS_LIMIT-1:0] mask;
    bit [RINGS_LIMIT-1:0] all;
    depth  = cfg.trace_depth;
    nrings = (cfg.num_rings > 2) ? 2 : cfg.num_rings;
    mask   = RINGS_LIMIT'((1 << nrings) - 1);
    all    = RINGS_LIMIT'((1 << cfg.num_rings) - 1);
    start_ref();
    env.regs.rd_check(REG_TRACE_FILTER, TRC_FILTER_RESET, "TRACE_FILTER after reset");
    env.regs.rd_check(REG_TRACE_COUNT, 0, "TRACE_COUNT after reset");
    env.regs.rd_check(REG_TRACE_STATUS, 0, "TRACE_STATUS after reset");
    // 1. Stop mode, default filter.
    trace_start(0, TRC_FILTER_RESET);
    t_clear = env.apb.last_setup_cycle;
    for (int r = 0; r < int'(nrings); r++) ring_logged(r, 4);
    for (int r = 0; r < int'(nrings); r++) begin
      jobs.delete();
      for (int n = 0; n < 2; n++) jobs.push_back(dbg_job(0, 0, -1, 0, 0, drng.range(1, 8)));
      submit_logged(r, jobs);
    end
    finish_rings(mask, 0);
    dbg.trace_readout(ent, status, count, wptr, dropped, 32'h1);
    vtm_tb_report::check(exp_log.size() < depth, "test error: scenario 1 overfills the trace");
    lost = trace_compare(ent, TRC_FILTER_RESET, "stop mode");
    ts_bound(ent, t_clear, "stop mode");
    vtm_tb_report::check(lost == dropped, $sformatf(
                         "stop mode: %0d events not recorded, TRACE_DROPPED %0d", lost, dropped));
    vtm_tb_report::check(count == ent.size() && wptr == count && status == 0, $sformatf(
                         "stop mode: COUNT %0d WPTR %0d STATUS 0x%0h after %0d entries",
                         count,
                         wptr,
                         status,
                         ent.size()
                         ));
    vtm_tb_report::info(
        $sformatf("stop mode: %0d events, %0d recorded, %0d dropped", exp_log.size(), count, dropped
        ));
    // 2. Filter.
    filt = (32'h1 << (TRC_FILTER_RING_LSB + nrings - 1)) | (32'h1 << TRC_KIND_TILE) |
        (32'h1 << TRC_KIND_DONE) | (32'h1 << TRC_KIND_STATE);
    trace_start(0, filt);
    env.regs.rd_check(REG_TRACE_FILTER, filt, "TRACE_FILTER");
    for (int r = 0; r < int'(nrings); r++) begin
      jobs.delete();
      for (int n = 0; n < 2; n++) jobs.push_back(dbg_job(0, 0, -1, 0, 0, drng.range(1, 8)));
      submit_logged(r, jobs);
    end
    finish_rings(mask, 0);
    dbg.trace_readout(ent, status, count, wptr, dropped, 32'h1);
    lost = trace_compare(ent, filt, "filter");
    vtm_tb_report::check(
        lost == dropped && count == ent.size() && count > 0, $sformatf(
        "filter: %0d entries, %0d events not recorded, DROPPED %0d", count, lost, dropped));
    // 3. Stop when full.
    env.sb.dbg_irq_allow = 2'b10;
    env.regs.set_irq_enable(4'b1000);
    rises = env.irqmon.n_tfull_rise;
    trace_start(0, TRC_FILTER_RESET);
    for (int r = int'(nrings); r < int'(cfg.num_rings); r++) ring_logged(r, 4);
    traffic(all, depth + 40, 1, 4096);
    env.regs.rd(REG_TRACE_COUNT, count);
    env.regs.rd(REG_TRACE_WPTR, wptr);
    env.regs.rd(REG_IRQ_STATUS, st);
    vtm_tb_report::check(st[IRQ_TRACE_FULL], "IRQ_STATUS.TRACE_FULL not set by a full trace");
    vtm_tb_report::check(
        env.irqmon.n_tfull_rise == rises + 1, $sformatf(
        "irq_trace_full_o rose %0d times, expected once", env.irqmon.n_tfull_rise - rises));
    traffic(all, exp_log.size() + 20, 1, 8);
    env.regs.rd_check(REG_TRACE_COUNT, count, "TRACE_COUNT after more events when full");
    env.regs.rd_check(REG_TRACE_WPTR, wptr, "TRACE_WPTR after more events when full");
    dbg.trace_readout(ent, status, count, wptr, dropped, 32'h1);
    lost = trace_compare(ent, TRC_FILTER_RESET, "stop when full");
    vtm_tb_report::check(
        count == depth && wptr == 0 && status == 32'h1, $sformatf(
        "stop when full: COUNT %0d WPTR %0d STATUS 0x%0h, depth %0d", count, wptr, status, depth));
    vtm_tb_report::check(
        lost >= dropped && lost == exp_log.size() - ent.size(), $sformatf(
        "stop when full: %0d events, %0d entries, DROPPED %0d", exp_log.size(), ent.size(), dropped
        ));
    vtm_tb_report::info(
        $sformatf(
        "stop when full: %0d events, %0d recorded, %0d dropped", exp_log.size(), ent.size(), dropped
        ));
    env.regs.wr(REG_IRQ_STATUS, 32'h1 << IRQ_TRACE_FULL);
    env.wait_cycles(8);
    vtm_tb_report::check(!env.irqmon.tfull_q, "irq_trace_full_o high after W1C");
    // 4. Wrap.
    rises = env.irqmon.n_tfull_rise;
    trace_start(1, TRC_FILTER_RESET);
    t_clear = env.apb.last_setup_cycle;
    traffic(all, depth + depth / 2 + 30, 1, 4096);
    dbg.trace_readout(ent, status, count, wptr, dropped, 32'h3);
    lost = trace_compare(ent, TRC_FILTER_RESET, "wrap");
    ts_bound(ent, t_clear, "wrap");
    vtm_tb_report::check(count == depth && status == 32'h3 && ent.size() == depth, $sformatf(
                         "wrap: COUNT %0d STATUS 0x%0h, %0d entries read, depth %0d",
                         count,
                         status,
                         ent.size(),
                         depth
                         ));
    vtm_tb_report::check(wptr == (exp_log.size() - dropped) % depth, $sformatf(
                         "wrap: WPTR %0d after %0d events of which %0d dropped (depth %0d)",
                         wptr,
                         exp_log.size(),
                         dropped,
                         depth
                         ));
    vtm_tb_report::check(
        env.irqmon.n_tfull_rise == rises + 1, $sformatf(
        "wrap: irq_trace_full_o rose %0d times, expected once", env.irqmon.n_tfull_rise - rises));
    vtm_tb_report::info($sformatf(
                        "wrap: %0d events, WPTR %0d, %0d dropped", exp_log.size(), wptr, dropped));
    env.regs.rd(REG_IRQ_STATUS, st);
    if (st[IRQ_TRACE_FULL]) env.regs.wr(REG_IRQ_STATUS, 32'h1 << IRQ_TRACE_FULL);
    env.regs.set_irq_enable(4'b0000);
    // 5. A burst over every ring (events below the depth, filter open).
    trace_start(0, TRC_FILTER_RESET);
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      jobs.delete();
      jobs.push_back(dbg_job(1, 1, MOD_QPSK, 1, 1, 12));
      submit_logged(r, jobs);
    end
    finish_rings(all, 0);
    dbg.trace_readout(ent, status, count, wptr, dropped, 32'h1);
    vtm_tb_report::check(exp_log.size() < depth, "test error: the burst overfills the trace");
    lost = trace_compare(ent, TRC_FILTER_RESET, "burst");
    vtm_tb_report::check(lost == dropped && count == ent.size(), $sformatf(
                         "burst: %0d events, %0d entries, %0d not recorded, DROPPED %0d",
                         exp_log.size(),
                         count,
                         lost,
                         dropped
                         ));
    vtm_tb_report::info(
        $sformatf("burst: %0d events, %0d recorded, %0d dropped", exp_log.size(), count, dropped));
    // CLEAR: pointers, count, dropped and status to 0.
    env.regs.wr(REG_TRACE_CTRL, 32'h4);
    env.regs.rd_check(REG_TRACE_COUNT, 0, "TRACE_COUNT after CLEAR");
    env.regs.rd_check(REG_TRACE_WPTR, 0, "TRACE_WPTR after CLEAR");
    env.regs.rd_check(REG_TRACE_DROPPED, 0, "TRACE_DROPPED after CLEAR");
    env.regs.rd_check(REG_TRACE_STATUS, 0, "TRACE_STATUS after CLEAR");
    env.regs.rd(REG_TRACE_CTRL, v);
    vtm_tb_report::check(v == 0, $sformatf("TRACE_CTRL reads 0x%08h after a CLEAR write", v));
  endtask
endclass
