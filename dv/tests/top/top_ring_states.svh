// top_ring_states: every state of the ring state machine read by software on every ring
// (register chapter, STATE, CTRL and the drain and abort sequences; descriptor chapter, ring
// state machine and status codes), both configurations (eight rings on the macro cell, two on
// the test chip). In turn, on all rings at once:
// - after reset: STATE reads IDLE on every ring;
// - drain: every ring set up (STATE reads RUNNING) and given one long job; once every ring has
//   dispatched tiles of its job, CTRL is written with DRAIN = 1 on every ring and the rings are
//   polled in turn: each reads DRAINING, then STOPPED, and nothing else; the jobs complete and
//   every ring register, status word and LLR is compared with the model;
// - abort: interrupts disabled, read responses delayed by 3,000 cycles, every ring enabled again
//   and given a descriptor that the model does not know (PROD written directly); once the
//   ring's descriptor read is out, CTRL is written with ABORT = 1 on every ring: each reads
//   ABORTING, then STOPPED, and nothing else; ERR_CODE ST_ABORTED, CONS and DONE_COUNT
//   unchanged, IRQ_STATUS.JOB_ERR and every ring's RING_ERR bit set, the descriptor's job not
//   started (no read of its H or y, no status word) and no AXI transaction left open. The
//   model has no abort: for it the ring, which had no job, is drained;
// - halt: every ring set up again with three jobs, one of which breaks a validation rule (ring
//   r: rule r + 1, rule 9 where rule 3 cannot fail): each ring reads HALTED at the
//   descriptor (ERR_CODE ST_BAD_DESC, against the model); the descriptor is repaired, the ring
//   enabled again, and every job completes as the model predicts (STATE RUNNING).
// Fixed seed.
class top_ring_states extends vtm_test_base;
  int unsigned tiles[RINGS_LIMIT];  // tile commands per ring
  bit abort_watch;
  int unsigned n_desc_ar[RINGS_LIMIT];  // descriptor reads of each ring while watched
  int unsigned n_job_ar[RINGS_LIMIT];  // reads of the H or y of ring r's unknown job
  vtm_job aj[RINGS_LIMIT];
  vtm_addr_t rbase[RINGS_LIMIT];
  int unsigned rsize[RINGS_LIMIT];
  int unsigned n_jobs;

  function new(vtm_env env_i);
    super.new("top_ring_states", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  task monitor();
    bit [QR_LIMIT-1:0] hs;
    vtm_addr_t a;
    forever begin
      @(negedge env.ctl.clk_i);
      hs = vtm_probe_pkg::top_vif.jm_tb_cmd_valid & vtm_probe_pkg::top_vif.jm_tb_cmd_ready;
      if (hs != '0) tiles[vtm_probe_pkg::top_vif.jm_tb_cmd.hdr.ring]++;
      if (!(abort_watch && env.axi_vif.arvalid && env.axi_vif.arready)) continue;
      a = env.axi_vif.araddr;
      for (int r = 0; r < int'(cfg.num_rings); r++) begin
        if (a >= rbase[r] && a < rbase[r] + vtm_addr_t'(64 * rsize[r])) n_desc_ar[r]++;
        if (aj[r] != null &&
            ((a >= aj[r].h_base && a < aj[r].h_base + vtm_addr_t'(aj[r].h_span())) ||
             (a >= aj[r].y_base && a < aj[r].y_base + vtm_addr_t'(aj[r].y_span()))))
          n_job_ar[r]++;
      end
    end
  endtask

  function vtm_job mkjob(int unsigned count, int unsigned nt, int unsigned modu, int unsigned k);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = nt;
    j.want_nr = 4;
    j.want_modu = int'(modu);
    j.want_k = k;
    j.want_g = 2;
    j.want_count = count;
    j.want_flags = 3;  // status write-back and interrupt on done
    env.seq.rand_job(j);
    env.seq.place(j);
    return j;
  endfunction

  function bit [RINGS_LIMIT-1:0] all_rings();
    return RINGS_LIMIT'((1 << cfg.num_rings) - 1);
  endfunction

  // STATE of ring r, read and sampled.
  task read_state(int r, output bit [31:0] st);
    env.regs.rd(env.regs.rreg(r, RR_STATE), st);
    env.cov.sample_state(r, st);
  endtask

  task expect_state(int r, bit [31:0] exp, string phase);
    bit [31:0] st;
    read_state(r, st);
    vtm_tb_report::check(st == exp, $sformatf(
                         "%s: ring %0d STATE %0d, expected %0d", phase, r, st, exp));
  endtask

  // Poll every ring in turn until each reads STOPPED or HALTED (or max_cycles pass): each must
  // read mid (DRAINING or ABORTING) at least once, then STOPPED, and before mid only RUNNING.
  task poll_all(bit [31:0] mid, string phase, longint unsigned max_cycles);
    bit [31:0] st;
    bit [RINGS_LIMIT-1:0] done;
    bit [RINGS_LIMIT-1:0] seen;
    bit [RINGS_LIMIT-1:0] bad;
    bit [31:0] last[RINGS_LIMIT];
    longint unsigned t0;
    done = ~all_rings();
    seen = '0;
    bad  = '0;
    t0   = env.ctl.cycle;
    while (done != '1 && env.ctl.cycle - t0 < max_cycles) begin
      for (int r = 0; r < int'(cfg.num_rings); r++) begin
        if (done[r]) continue;
        read_state(r, st);
        last[r] = st;
        if (st == mid) seen[r] = 1'b1;
        else if (st == RING_STOPPED || st == RING_HALTED) done[r] = 1'b1;
        else if (!(st == RING_RUNNING && !seen[r])) bad[r] = 1'b1;
      end
    end
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      vtm_tb_report::check(seen[r], $sformatf("%s: ring %0d STATE never read %0d", phase, r, mid));
      vtm_tb_report::check(
          !bad[r], $sformatf(
          "%s: ring %0d STATE read other than RUNNING, %0d or STOPPED", phase, r, mid));
      vtm_tb_report::check(done[r] && last[r] == RING_STOPPED, $sformatf(
                           "%s: ring %0d STATE %0d at the end, expected STOPPED", phase, r, last[r]
                           ));
    end
  endtask

  task drain_phase();
    vtm_job q[$];
    longint unsigned t0;
    bit all;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      new_ring(r, 4);
      expect_state(r, RING_RUNNING, "drain: after set-up");
    end
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      q.delete();
      q.push_back(mkjob(160, 4, MOD_QAM16, (cfg.k_max < 6) ? cfg.k_max : 6));
      env.seq.submit(r, q);
      n_jobs++;
    end
    // Every ring's job is active (it dispatched tiles) before the drain.
    t0 = env.ctl.cycle;
    do begin
      @(env.ctl.cb);
      all = 1'b1;
      for (int r = 0; r < int'(cfg.num_rings); r++) if (tiles[r] < 2) all = 1'b0;
    end while (!all && env.ctl.cycle - t0 < 100_000);
    vtm_tb_report::check(all, "drain: a ring dispatched no tiles of its job (test error)");
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      env.regs.wr(env.regs.rreg(r, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[r]), 8'h03});
      env.sb.on_drain(r);
    end
    poll_all(RING_DRAINING, "drain", 400_000);
    finish_rings(all_rings(), 1'b1, 400_000);
    for (int r = 0; r < int'(cfg.num_rings); r++)
      expect_state(r, RING_STOPPED, "drain: at the end");
  endtask

  task abort_phase();
    bit [31:0] w[16];
    bit [31:0] cons0[RINGS_LIMIT];
    bit [31:0] dc0[RINGS_LIMIT];
    bit [31:0] v;
    bit [31:0] irq;
    bit [31:0] rerr;
    int unsigned idx;
    int unsigned nxt;
    longint unsigned t0;
    vtm_addr_t da[RINGS_LIMIT];
    bit all;
    env.regs.set_irq_enable(4'b0000);
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      env.regs.rd(env.regs.rreg(r, RR_CONS), cons0[r]);
      env.regs.rd(env.regs.rreg(r, RR_DONE_COUNT), dc0[r]);
      rbase[r] = env.regs.ring_base[r];
      rsize[r] = env.regs.ring_size[r];
      n_desc_ar[r] = 0;
      n_job_ar[r] = 0;
      env.regs.ring_enable(r);
      expect_state(r, RING_RUNNING, "abort: enabled again");
    end
    cfg.rd_latency = 3000;
    abort_watch = 1'b1;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      // A descriptor the model does not know, at PROD; the PROD write goes to the register only.
      aj[r] = mkjob(8, 2, MOD_QPSK, 2);
      idx   = env.regs.ring_prod[r];
      nxt   = (idx + 1 == rsize[r]) ? 0 : idx + 1;
      da[r] = env.regs.desc_addr(r, idx);
      aj[r].desc_words(w);
      for (int i = 0; i < 16; i++) env.mem.write32(da[r] + vtm_addr_t'(4 * i), w[i]);
      env.regs.wr(env.regs.rreg(r, RR_PROD), 32'(nxt));
    end
    t0 = env.ctl.cycle;
    do begin
      @(env.ctl.cb);
      all = 1'b1;
      for (int r = 0; r < int'(cfg.num_rings); r++) if (n_desc_ar[r] == 0) all = 1'b0;
    end while (!all && env.ctl.cycle - t0 < 5000);
    vtm_tb_report::check(all, "abort: a ring did not read its new descriptor (test error)");
    for (int r = 0; r < int'(cfg.num_rings); r++)
      env.regs.wr(env.regs.rreg(r, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[r]), 8'h05});
    poll_all(RING_ABORTING, "abort", 50_000);
    cfg.rd_latency = 40;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      env.regs.rd(env.regs.rreg(r, RR_ERR_CODE), v);
      vtm_tb_report::check(v == ST_ABORTED, $sformatf(
                           "abort: ring %0d ERR_CODE %0d, expected ST_ABORTED", r, v));
      env.regs.rd(env.regs.rreg(r, RR_CONS), v);
      vtm_tb_report::check(
          v == cons0[r], $sformatf(
          "abort: ring %0d CONS %0d, expected %0d (no job completed)", r, v, cons0[r]));
      env.regs.rd(env.regs.rreg(r, RR_DONE_COUNT), v);
      vtm_tb_report::check(v == dc0[r], $sformatf(
                           "abort: ring %0d DONE_COUNT %0d, expected %0d", r, v, dc0[r]));
    end
    env.regs.rd(REG_IRQ_STATUS, irq);
    env.regs.rd(REG_RING_ERR, rerr);
    vtm_tb_report::check(irq[IRQ_JOB_ERR] && rerr == 32'(all_rings()), $sformatf(
                         "abort: IRQ_STATUS 0x%08h RING_ERR 0x%08h, expected JOB_ERR and 0x%02h",
                         irq,
                         rerr,
                         all_rings()
                         ));
    vtm_tb_report::check(!env.irqmon.err_q && !env.irqmon.done_q,
                         "abort: an interrupt output high with IRQ_ENABLE 0");
    // The delayed descriptor reads come back; nothing of the aborted descriptors' jobs runs.
    t0 = env.ctl.cycle;
    while (!env.slave.idle() && env.ctl.cycle - t0 < 10_000) @(env.ctl.cb);
    repeat (200) @(env.ctl.cb);
    abort_watch = 1'b0;
    vtm_tb_report::check(env.slave.idle(), "abort: AXI transactions still open");
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      vtm_tb_report::check(n_job_ar[r] == 0 && !env.mem.was_written(da[r] + 4 * DW_STATUS),
                           $sformatf(
                           "abort: ring %0d: the aborted job ran (%0d reads, status %0d)",
                           r,
                           n_job_ar[r],
                           env.mem.was_written(
                               da[r] + 4 * DW_STATUS
                           )
                           ));
      expect_state(r, RING_STOPPED, "abort: after the reads returned");
      // The model has no abort: the ring, which had no job, is drained for it.
      env.sb.on_drain(r);
    end
    if (irq != 0) env.regs.wr(REG_IRQ_STATUS, irq);
    if (rerr != 0) env.regs.wr(REG_RING_ERR, rerr);
    env.regs.rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    env.regs.rd_check(REG_RING_ERR, 32'h0, "RING_ERR after clear");
  endtask

  task halt_phase();
    vtm_job jobs[RINGS_LIMIT][$];
    int unsigned pos[RINGS_LIMIT];
    int unsigned rule;
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      new_ring(r, 4);
      for (int n = 0; n < 3; n++) jobs[r].push_back(mkjob(10, 1 + (r + n) % 4, MOD_QAM16, 3));
      pos[r] = r % 3;
      rule   = r + 1;
      if (!jobs[r][pos[r]].break_rule(rule, r, cfg.k_max, cfg.mod_max)) begin
        rule = 9;
        void'(jobs[r][pos[r]].break_rule(rule, r, cfg.k_max, cfg.mod_max));
      end
      env.cov.sample_bad(rule);
      env.cov.sample_err(2, 2);
      vtm_tb_report::info($sformatf("halt: ring %0d, job %0d breaks rule %0d", r, pos[r], rule));
      env.seq.submit(r, jobs[r]);
      n_jobs += 3;
    end
    finish_rings(all_rings());
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      expect_state(r, RING_HALTED, "halt: after the bad descriptor");
      env.regs.rd_check(env.regs.rreg(r, RR_ERR_CODE), 32'(ST_BAD_DESC), $sformatf(
                        "halt: ring %0d ERR_CODE", r));
      env.regs.rd_check(env.regs.rreg(r, RR_CONS), 32'(pos[r]), $sformatf("halt: ring %0d CONS", r
                        ));
    end
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      jobs[r][pos[r]].clear_overrides();
      env.regs.write_desc(r, pos[r], jobs[r][pos[r]]);
      env.regs.ring_enable(r);
    end
    finish_rings(all_rings());
    for (int r = 0; r < int'(cfg.num_rings); r++) expect_state(r, RING_RUNNING, "halt: repaired");
  endtask

  virtual task body();
    foreach (tiles[r]) tiles[r] = 0;
    foreach (aj[r]) aj[r] = null;
    abort_watch = 1'b0;
    n_jobs = 0;
    for (int r = 0; r < int'(cfg.num_rings); r++) expect_state(r, RING_IDLE, "after reset");
    fork
      monitor();
    join_none
    env.regs.set_irq_enable(4'b0011);
    drain_phase();
    abort_phase();
    halt_phase();
    min_jobs = n_jobs;
    vtm_tb_report::info($sformatf("ring states: %0d jobs on %0d rings", n_jobs, cfg.num_rings));
  endtask
endclass
