// top_ring_drain: DRAIN of a ring while its jobs are active (register chapter, CTRL.DRAIN and the
// drain sequence; descriptor chapter, ring state machine; job manager, "Errors, drain and
// abort"), on every configuration. After reset every ring's STATE reads IDLE. Ring 1 gets five
// long jobs, every other ring three; once ring 1 has dispatched tiles of its first job, CTRL is
// written with DRAIN = 1 (WEIGHT and ENABLE as before) and STATE is polled. Checked:
// - STATE reads DRAINING, then STOPPED (nothing else);
// - the jobs in flight finish: CONS and DONE_COUNT at STOPPED are equal, at least 1 and below
//   the five submitted; each finished job's status word was written, no job from CONS on has
//   its status word or an LLR byte written;
// - nothing more is fetched: from the first DRAINING read until the ring is enabled again, no
//   AXI read of ring 1's descriptors, and no read of the H or y areas of a job from CONS on;
//   while the ring is STOPPED, no AXI read of any of ring 1's areas;
// - the other rings keep running: they dispatch tiles (tile-command port, bound probe
//   vtm_top_probe) while ring 1 drains and while it is stopped, and read RUNNING.
// Ring 1 is then enabled again (CTRL ENABLE = 1: fetch from CONS); every job of every ring
// completes and is compared bit for bit by the scoreboard against the model, which sees the
// drain and the restart as no event (the jobs' outcome does not depend on them).
// Last, with interrupts disabled and read responses delayed by 3,000 cycles, a descriptor that the
// model does not know is put into ring 1 and ABORT is written while its descriptor read is
// outstanding (no active job): STATE reads ABORTING, then STOPPED; ERR_CODE is ST_ABORTED, CONS
// and DONE_COUNT do not move, IRQ_STATUS.JOB_ERR and RING_ERR bit 1 are set; the descriptor's job
// is not started (no read of its H or y, no status word). Fixed seed.
class top_ring_drain extends vtm_test_base;
  localparam int DrainRing = 1;
  localparam int unsigned DrainJobs = 5;
  localparam int unsigned OtherJobs = 3;

  vtm_job djobs[$];  // ring DrainRing's jobs, ring order from index 0
  int unsigned tiles[RINGS_LIMIT];
  bit drain_seen;  // a STATE read returned DRAINING; reads of ring DrainRing are watched
  bit stopped;  // STATE read STOPPED and the ring was not enabled again yet
  int unsigned n_desc_ar;  // descriptor reads of ring DrainRing while watched
  int unsigned n_stop_ar;  // reads of ring DrainRing's areas while stopped
  int unsigned ar_job[$];  // job index of each H or y read of ring DrainRing while watched
  vtm_addr_t ring_base;
  int unsigned ring_size;
  bit abort_watch;  // the abort phase: descriptor reads and reads of job aj are counted
  int unsigned n_abort_desc_ar;
  int unsigned n_abort_job_ar;
  vtm_job aj;

  function new(vtm_env env_i);
    super.new("top_ring_drain", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  task monitor();
    bit [QR_LIMIT-1:0] hs;
    vtm_addr_t a;
    forever begin
      @(negedge env.ctl.clk_i);
      hs = vtm_probe_pkg::top_vif.jm_tb_cmd_valid & vtm_probe_pkg::top_vif.jm_tb_cmd_ready;
      if (hs != '0) tiles[vtm_probe_pkg::top_vif.jm_tb_cmd.hdr.ring]++;
      if (abort_watch && env.axi_vif.arvalid && env.axi_vif.arready) begin
        a = env.axi_vif.araddr;
        if (a >= ring_base && a < ring_base + vtm_addr_t'(64 * ring_size)) n_abort_desc_ar++;
        if ((a >= aj.h_base && a < aj.h_base + vtm_addr_t'(aj.h_span())) ||
            (a >= aj.y_base && a < aj.y_base + vtm_addr_t'(aj.y_span())))
          n_abort_job_ar++;
      end
      if (!(drain_seen && env.axi_vif.arvalid && env.axi_vif.arready)) continue;
      a = env.axi_vif.araddr;
      if (a >= ring_base && a < ring_base + vtm_addr_t'(64 * ring_size)) begin
        n_desc_ar++;
        if (stopped) n_stop_ar++;
      end
      foreach (djobs[i]) begin
        if ((a >= djobs[i].h_base && a < djobs[i].h_base + vtm_addr_t'(djobs[i].h_span())) ||
            (a >= djobs[i].y_base && a < djobs[i].y_base + vtm_addr_t'(djobs[i].y_span()))) begin
          ar_job.push_back(i);
          if (stopped) n_stop_ar++;
        end
      end
    end
  endtask

  function vtm_job mkjob(int unsigned count);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = 2;
    j.want_nr = 3;
    j.want_modu = 1;
    j.want_k = 3;
    j.want_g = 2;
    j.want_count = count;
    j.want_flags = 3;  // status write-back and interrupt on done
    env.seq.rand_job(j);
    env.seq.place(j);
    return j;
  endfunction

  // Tiles dispatched by the rings other than DrainRing.
  function int unsigned other_tiles();
    int unsigned n;
    n = 0;
    for (int r = 0; r < int'(cfg.num_rings); r++) if (r != DrainRing) n += tiles[r];
    return n;
  endfunction

  virtual task body();
    vtm_job q[$];
    bit [31:0] st;
    bit [31:0] cons;
    bit [31:0] dc;
    bit [31:0] sw;
    bit [RINGS_LIMIT-1:0] mask;
    longint unsigned t0;
    int unsigned n_other_drain;
    int unsigned n_other_stop;
    int unsigned n_jobs;
    int unsigned n_bad;
    bit bad_state;
    vtm_addr_t da;
    foreach (tiles[r]) tiles[r] = 0;
    drain_seen = 1'b0;
    stopped = 1'b0;
    n_desc_ar = 0;
    n_stop_ar = 0;
    // Reset state of every ring.
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      env.regs.rd(env.regs.rreg(r, RR_STATE), st);
      env.cov.sample_state(r, st);
      vtm_tb_report::check(st == RING_IDLE, $sformatf(
                           "drain: ring %0d STATE %0d after reset, expected IDLE", r, st));
    end
    fork
      monitor();
    join_none
    mask   = '0;
    n_jobs = 0;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      new_ring(r, 8, 2);
      mask[r] = 1'b1;
    end
    ring_base = env.regs.ring_base[DrainRing];
    ring_size = env.regs.ring_size[DrainRing];
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (r == DrainRing) continue;
      q.delete();
      for (int unsigned n = 0; n < OtherJobs; n++) q.push_back(mkjob(64));
      env.seq.submit(r, q);
      n_jobs += OtherJobs;
    end
    for (int unsigned n = 0; n < DrainJobs; n++) djobs.push_back(mkjob(48));
    env.seq.submit(DrainRing, djobs);
    n_jobs += DrainJobs;
    min_jobs = n_jobs;
    // Drain once the ring's first job is dispatching.
    t0 = env.ctl.cycle;
    while (tiles[DrainRing] < 4 && env.ctl.cycle - t0 < 200_000) @(env.ctl.cb);
    vtm_tb_report::check(tiles[DrainRing] >= 4, "drain: ring 1 dispatched no tiles (test error)");
    env.regs.wr(env.regs.rreg(DrainRing, RR_CTRL), {
                20'b0, 4'(env.regs.ring_weight[DrainRing]), 8'h03});
    n_other_drain = other_tiles();
    bad_state = 1'b0;
    t0 = env.ctl.cycle;
    do begin
      env.regs.rd(env.regs.rreg(DrainRing, RR_STATE), st);
      env.cov.sample_state(DrainRing, st);
      if (st == RING_DRAINING) drain_seen = 1'b1;
      else if (st != RING_STOPPED && !(st == RING_RUNNING && !drain_seen)) bad_state = 1'b1;
    end while (st != RING_STOPPED && st != RING_HALTED && env.ctl.cycle - t0 < 400_000);
    vtm_tb_report::check(drain_seen, "drain: ring 1 STATE never read DRAINING");
    vtm_tb_report::check(!bad_state, "drain: ring 1 STATE read other than DRAINING or STOPPED");
    vtm_tb_report::check(st == RING_STOPPED, $sformatf(
                         "drain: ring 1 STATE %0d at the end of the drain, expected STOPPED", st));
    stopped = 1'b1;
    n_other_drain = other_tiles() - n_other_drain;
    env.regs.rd(env.regs.rreg(DrainRing, RR_CONS), cons);
    env.regs.rd(env.regs.rreg(DrainRing, RR_DONE_COUNT), dc);
    vtm_tb_report::info($sformatf(
                        {
                          "drain: ring 1 STOPPED with CONS %0d, DONE_COUNT %0d; ",
                          "%0d tiles of other rings during the drain"
                        },
                        cons,
                        dc,
                        n_other_drain
                        ));
    vtm_tb_report::check(
        cons >= 1 && cons < DrainJobs && dc == cons, $sformatf(
        "drain: CONS %0d DONE_COUNT %0d, expected equal, from 1 to %0d", cons, dc, DrainJobs - 1));
    // Finished jobs wrote their status; the others wrote nothing.
    for (int unsigned i = 0; i < DrainJobs; i++) begin
      da = env.regs.desc_addr(DrainRing, i);
      n_bad = 0;
      for (int unsigned b = 0; b < djobs[i].llr_bytes(); b++)
      if (env.mem.was_written(djobs[i].llr_base + vtm_addr_t'(b))) n_bad++;
      if (i < cons) begin
        vtm_tb_report::check(env.mem.was_written(da + 56), $sformatf(
                             "drain: finished job %0d of ring 1 has no status word written", i));
      end else begin
        vtm_tb_report::check(!env.mem.was_written(da + 56) && n_bad == 0, $sformatf(
                             {
                               "drain: job %0d of ring 1 (CONS %0d) wrote its status word (%0d) ",
                               "or %0d LLR bytes"
                             },
                             i,
                             cons,
                             env.mem.was_written(
                                 da + 56
                             ),
                             n_bad
                             ));
      end
    end
    // Nothing fetched for jobs that had not started.
    n_bad = 0;
    foreach (ar_job[i]) if (ar_job[i] >= cons) n_bad++;
    vtm_tb_report::check(n_desc_ar == 0 && n_bad == 0, $sformatf(
                         {
                           "drain: after DRAINING, ",
                           "%0d descriptor reads of ring 1 and %0d reads of jobs from CONS %0d on"
                         },
                         n_desc_ar,
                         n_bad,
                         cons
                         ));
    // The other rings keep running while ring 1 is stopped.
    n_other_stop = other_tiles();
    repeat (3000) @(env.ctl.cb);
    n_other_stop = other_tiles() - n_other_stop;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      env.regs.rd(env.regs.rreg(r, RR_STATE), st);
      env.cov.sample_state(r, st);
      if (r == DrainRing)
        vtm_tb_report::check(st == RING_STOPPED, $sformatf(
                             "drain: ring 1 STATE %0d while stopped", st));
      else
        vtm_tb_report::check(
            st == RING_RUNNING, $sformatf(
            "drain: ring %0d STATE %0d while ring 1 is stopped, expected RUNNING", r, st));
    end
    vtm_tb_report::check(n_other_drain > 0 && n_other_stop > 0, $sformatf(
                         {
                           "drain: other rings dispatched %0d tiles during the drain and %0d ",
                           "while ring 1 was stopped"
                         },
                         n_other_drain,
                         n_other_stop
                         ));
    vtm_tb_report::check(n_stop_ar == 0, $sformatf(
                         "drain: %0d AXI reads of ring 1's areas while it was STOPPED", n_stop_ar));
    // Enabled again: the ring fetches from CONS; everything completes as the model predicts.
    drain_seen = 1'b0;
    stopped = 1'b0;
    env.regs.wr(env.regs.rreg(DrainRing, RR_CTRL), {
                20'b0, 4'(env.regs.ring_weight[DrainRing]), 8'h01});
    finish_rings(mask, 1'b1, 1_500_000);
    vtm_tb_report::info($sformatf("drain: %0d jobs submitted", n_jobs));
    abort_phase();
  endtask

  // ABORT of ring 1 with its descriptor read outstanding and no active job. The descriptor is
  // written to memory and PROD to the register directly, so the model does not know the job.
  task abort_phase();
    bit [31:0] w[16];
    bit [31:0] st;
    bit [31:0] cons0;
    bit [31:0] dc0;
    bit [31:0] v;
    bit [31:0] irq;
    bit [31:0] rerr;
    int unsigned idx;
    int unsigned nxt;
    longint unsigned t0;
    bit abort_seen;
    bit bad_state;
    vtm_addr_t da;
    env.regs.set_irq_enable(4'b0000);
    env.regs.rd(env.regs.rreg(DrainRing, RR_CONS), cons0);
    env.regs.rd(env.regs.rreg(DrainRing, RR_DONE_COUNT), dc0);
    aj  = mkjob(8);
    idx = env.regs.ring_prod[DrainRing];
    nxt = (idx + 1 == ring_size) ? 0 : idx + 1;
    da  = env.regs.desc_addr(DrainRing, idx);
    aj.desc_words(w);
    for (int i = 0; i < 16; i++) env.mem.write32(da + vtm_addr_t'(4 * i), w[i]);
    n_abort_desc_ar = 0;
    n_abort_job_ar = 0;
    cfg.rd_latency = 3000;
    abort_watch = 1'b1;
    env.regs.wr(env.regs.rreg(DrainRing, RR_PROD), 32'(nxt));
    t0 = env.ctl.cycle;
    while (n_abort_desc_ar == 0 && env.ctl.cycle - t0 < 5000) @(env.ctl.cb);
    vtm_tb_report::check(n_abort_desc_ar > 0,
                         "abort: ring 1 did not read the new descriptor (test error)");
    env.regs.wr(env.regs.rreg(DrainRing, RR_CTRL), {
                20'b0, 4'(env.regs.ring_weight[DrainRing]), 8'h05});
    abort_seen = 1'b0;
    bad_state = 1'b0;
    t0 = env.ctl.cycle;
    do begin
      env.regs.rd(env.regs.rreg(DrainRing, RR_STATE), st);
      env.cov.sample_state(DrainRing, st);
      if (st == RING_ABORTING) abort_seen = 1'b1;
      else if (st != RING_STOPPED && !(st == RING_RUNNING && !abort_seen)) bad_state = 1'b1;
    end while (st != RING_STOPPED && st != RING_HALTED && env.ctl.cycle - t0 < 50_000);
    cfg.rd_latency = 40;
    vtm_tb_report::check(abort_seen, "abort: ring 1 STATE never read ABORTING");
    vtm_tb_report::check(!bad_state, "abort: ring 1 STATE read other than ABORTING or STOPPED");
    vtm_tb_report::check(st == RING_STOPPED, $sformatf(
                         "abort: ring 1 STATE %0d at the end of the abort, expected STOPPED", st));
    env.regs.rd(env.regs.rreg(DrainRing, RR_ERR_CODE), v);
    vtm_tb_report::check(v == ST_ABORTED, $sformatf(
                         "abort: ring 1 ERR_CODE %0d, expected ST_ABORTED", v));
    env.regs.rd(env.regs.rreg(DrainRing, RR_CONS), v);
    vtm_tb_report::check(v == cons0, $sformatf(
                         "abort: ring 1 CONS %0d, expected %0d (no job completed)", v, cons0));
    env.regs.rd(env.regs.rreg(DrainRing, RR_DONE_COUNT), v);
    vtm_tb_report::check(v == dc0, $sformatf("abort: ring 1 DONE_COUNT %0d, expected %0d", v, dc0));
    env.regs.rd(REG_IRQ_STATUS, irq);
    env.regs.rd(REG_RING_ERR, rerr);
    vtm_tb_report::check(
        irq[IRQ_JOB_ERR] && rerr == (32'h1 << DrainRing), $sformatf(
        "abort: IRQ_STATUS 0x%08h RING_ERR 0x%08h, expected JOB_ERR and ring 1", irq, rerr));
    repeat (200) @(env.ctl.cb);
    abort_watch = 1'b0;
    vtm_tb_report::check(n_abort_job_ar == 0 && !env.mem.was_written(da + 56), $sformatf(
                         "abort: the aborted descriptor's job was started (%0d reads, status %0d)",
                         n_abort_job_ar,
                         env.mem.was_written(
                             da + 56
                         )
                         ));
    if (irq != 0) env.regs.wr(REG_IRQ_STATUS, irq);
    if (rerr != 0) env.regs.wr(REG_RING_ERR, rerr);
    env.regs.rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    vtm_tb_report::check(env.slave.idle(), "abort: AXI transactions still open at the end");
  endtask
endclass
