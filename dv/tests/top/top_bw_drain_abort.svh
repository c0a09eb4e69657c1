// top_bw_drain_abort: DRAIN and ABORT of a throttled ring (register chapter, "Bandwidth
// regulation", CTRL.DRAIN, CTRL.ABORT and the ring state machine), on every configuration.
// Ring 0 is regulated, ring 1 is not and runs one long job throughout. Beats are counted per
// ring at the AXI address handshakes (top_bw_base).
// Drain: ring 0 at 1 % of the bus (BURST 64) gets three jobs of 120 vectors (more beats each
// than BURST); once its first job has dispatched more tiles than the full bucket pays for (it
// is throttled), CTRL is written with DRAIN = 1. Checked: STATE reads DRAINING, then
// STOPPED; CONS and DONE_COUNT are equal, at least 1 and below 3; ring 0's beats from its
// regulation on to the STOPPED read are at most RATE x cycles / 65536 plus BURST (the drain does
// not lift the regulation); ring 1 dispatched tiles meanwhile. Regulation off, ring 0 enabled
// again: its remaining jobs complete and are compared with the model.
// Abort: ring 0 at RATE 0 with BURST 64 gets a small job it can pay for (the bucket starts
// full); after it, ring 0's BW_LEVEL must read BURST minus the beats the test counted on the bus
// for ring 0 meanwhile (rate 0: the level only falls by the charges), and it must be below the
// threshold of a descriptor read (its cost plus the largest tile cost: 4 + 23 beats on the
// macro cell, 8 + 39 on the test chip). A descriptor the model does not know is put into ring 0
// and PROD written: ring 0 must not read it for 3,000 cycles (throttled); ABORT is written:
// STATE reads ABORTING (or at once STOPPED), then STOPPED, ERR_CODE ST_ABORTED, CONS and
// DONE_COUNT unchanged, no read of the job's H or y. Ring 1 keeps dispatching tiles while ring 0
// waits, and completes as the model predicts. Fixed seed.
class top_bw_drain_abort extends top_bw_base;
  localparam int unsigned Burst = 64;
  localparam int unsigned DrainJobs = 3;

  function new(vtm_env env_i);
    super.new("top_bw_drain_abort", env_i);
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  task poll_state(int r, int unsigned mid, output bit [31:0] st, output bit mid_seen,
                  output bit bad);
    longint unsigned t0;
    mid_seen = 1'b0;
    bad = 1'b0;
    t0 = env.ctl.cycle;
    do begin
      env.regs.rd(env.regs.rreg(r, RR_STATE), st);
      env.cov.sample_state(r, st);
      if (st == mid) mid_seen = 1'b1;
      else if (st != RING_STOPPED && !(st == RING_RUNNING && !mid_seen)) bad = 1'b1;
    end while (st != RING_STOPPED && st != RING_HALTED && env.ctl.cycle - t0 < 400_000);
  endtask

  task drain_phase();
    vtm_job q[$];
    bit [31:0] st;
    bit [31:0] cons;
    bit [31:0] dc;
    bit seen;
    bit bad;
    longint unsigned t_on;
    longint unsigned b_on;
    longint unsigned tl1;
    longint unsigned t0;
    real allow;
    int unsigned rate;
    int unsigned tiles_thr;
    rate = rate_permille(10);
    tiles_thr = cfg.testchip ? 10 : 20;
    bw_set(0, 1'b1, rate, Burst);
    t_on = env.ctl.cycle;
    b_on = beats[0];
    for (int unsigned n = 0; n < DrainJobs; n++) q.push_back(bw_job(0, 120, 12));
    env.seq.submit(0, q);
    t0 = env.ctl.cycle;
    // Past the tiles that the full bucket pays for: ring 0 is throttled inside its first job.
    while (tiles[0] < tiles_thr && env.ctl.cycle - t0 < 100_000) @(env.ctl.cb);
    vtm_tb_report::check(
        tiles[0] >= tiles_thr, $sformatf(
        "bw drain: ring 0 dispatched %0d tiles, %0d expected (test error)", tiles[0], tiles_thr));
    tl1 = tiles[1];
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), 8'h03});
    poll_state(0, RING_DRAINING, st, seen, bad);
    vtm_tb_report::check(seen, "bw drain: ring 0 STATE never read DRAINING");
    vtm_tb_report::check(!bad, "bw drain: ring 0 STATE read other than DRAINING or STOPPED");
    vtm_tb_report::check(st == RING_STOPPED, $sformatf(
                         "bw drain: ring 0 STATE %0d at the end of the drain, expected STOPPED", st
                         ));
    allow = real'(rate) * real'(env.ctl.cycle - t_on) / 65536.0 + real'(Burst);
    vtm_tb_report::info($sformatf(
                        "bw drain: ring 0 moved %0d beats in %0d cycles at RATE %0d (max %0.1f)",
                        beats[0] - b_on,
                        env.ctl.cycle - t_on,
                        rate,
                        allow
                        ));
    vtm_tb_report::check(real'(beats[0] - b_on) <= allow, $sformatf(
                         "bw drain: ring 0 moved %0d beats, %0.1f allowed", beats[0] - b_on, allow
                         ));
    env.regs.rd(env.regs.rreg(0, RR_CONS), cons);
    env.regs.rd(env.regs.rreg(0, RR_DONE_COUNT), dc);
    vtm_tb_report::check(
        cons >= 1 && cons < DrainJobs && dc == cons, $sformatf(
        "bw drain: CONS %0d DONE_COUNT %0d, expected equal, from 1 to %0d", cons, dc, DrainJobs - 1
        ));
    vtm_tb_report::check(tiles[1] > tl1, "bw drain: ring 1 dispatched no tile during the drain");
    // Regulation off, enabled again: the rest of ring 0's jobs complete.
    bw_set(0, 1'b0, 0, Burst);
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), 8'h01});
    finish_rings(RINGS_LIMIT'(1), 1'b1, 400_000);
  endtask

  task abort_phase();
    vtm_job q[$];
    vtm_job aj;
    bit [31:0] w[16];
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] lvl;
    bit [31:0] cons0;
    bit [31:0] dc0;
    bit [31:0] irq;
    bit [31:0] rerr;
    bit seen;
    bit bad;
    longint unsigned b_on;
    longint unsigned b_wait;
    longint unsigned tl1;
    longint unsigned thr;
    int unsigned idx;
    int unsigned nxt;
    int unsigned jn;
    vtm_addr_t da;
    range_t ja[$];
    thr = cfg.testchip ? 8 + 39 : 4 + 23;
    bw_set(0, 1'b1, 0, Burst);
    b_on = beats[0];
    // A job the full bucket pays for, leaving the level below a descriptor read's threshold.
    jn   = cfg.testchip ? 12 : 48;
    q.push_back(bw_job(0, jn, 12));
    env.seq.submit(0, q);
    finish_rings(RINGS_LIMIT'(1), 1'b1, 200_000);
    repeat (200) @(env.ctl.cb);
    env.regs.rd(env.regs.rreg(0, RR_BW_LEVEL), lvl);
    vtm_tb_report::info(
        $sformatf(
        "bw abort: ring 0 moved %0d beats at RATE 0, BW_LEVEL 0x%08h", beats[0] - b_on, lvl));
    vtm_tb_report::check(longint'(lvl) == (longint'(Burst) - longint'(beats[0] - b_on)) << 16,
                         $sformatf(
                         "bw abort: BW_LEVEL 0x%08h, BURST %0d minus %0d beats moved is 0x%08h",
                         lvl,
                         Burst,
                         beats[0] - b_on,
                         (longint'(Burst) - longint'(beats[0] - b_on)) << 16
                         ));
    vtm_tb_report::check(
        longint'(lvl >> 16) < longint'(thr), $sformatf(
        "bw abort: BW_LEVEL %0d beats not below the threshold %0d (test error)", lvl >> 16, thr));
    // A descriptor the model does not know, then PROD.
    env.regs.set_irq_enable(4'b0000);
    env.regs.rd(env.regs.rreg(0, RR_CONS), cons0);
    env.regs.rd(env.regs.rreg(0, RR_DONE_COUNT), dc0);
    aj = env.seq.new_job();
    aj.want_nt = 2;
    aj.want_nr = 2;
    aj.want_modu = 0;
    aj.want_k = 2;
    aj.want_g = 12;
    aj.want_count = 24;
    aj.want_compact = 1'b1;
    env.seq.rand_job(aj);
    aj.h_base   = env.alloc.alloc_in(aj.h_span(), cfg.beat_bytes(), 0);
    aj.y_base   = env.alloc.alloc_in(aj.y_span(), cfg.beat_bytes(), 0);
    aj.llr_base = env.alloc.alloc_out(aj.llr_bytes(), cfg.beat_bytes(), 0);
    foreach (aj.h_img[i]) env.mem.write32(aj.h_base + vtm_addr_t'(4 * i), aj.h_img[i]);
    foreach (aj.y_img[i]) env.mem.write32(aj.y_base + vtm_addr_t'(4 * i), aj.y_img[i]);
    add_job(0, aj);
    idx = env.regs.ring_prod[0];
    nxt = (idx + 1 == env.regs.ring_size[0]) ? 0 : idx + 1;
    da  = env.regs.desc_addr(0, idx);
    aj.desc_words(w);
    for (int i = 0; i < 16; i++) env.mem.write32(da + vtm_addr_t'(4 * i), w[i]);
    b_wait = beats[0];
    tl1 = tiles[1];
    env.regs.wr(env.regs.rreg(0, RR_PROD), 32'(nxt));
    repeat (3000) @(env.ctl.cb);
    vtm_tb_report::check(
        beats[0] == b_wait, $sformatf(
        "bw abort: ring 0 at RATE 0 below the threshold moved %0d beats", beats[0] - b_wait));
    vtm_tb_report::check(tiles[1] > tl1, "bw abort: ring 1 dispatched no tile beside ring 0");
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), 8'h05});
    poll_state(0, RING_ABORTING, st, seen, bad);
    vtm_tb_report::check(!bad, "bw abort: ring 0 STATE read other than ABORTING or STOPPED");
    vtm_tb_report::check(st == RING_STOPPED, $sformatf(
                         "bw abort: ring 0 STATE %0d at the end of the abort, expected STOPPED", st
                         ));
    env.regs.rd(env.regs.rreg(0, RR_ERR_CODE), v);
    vtm_tb_report::check(v == ST_ABORTED, $sformatf(
                         "bw abort: ring 0 ERR_CODE %0d, expected ST_ABORTED", v));
    env.regs.rd(env.regs.rreg(0, RR_CONS), v);
    vtm_tb_report::check(v == cons0, $sformatf("bw abort: ring 0 CONS %0d, expected %0d", v, cons0
                         ));
    env.regs.rd(env.regs.rreg(0, RR_DONE_COUNT), v);
    vtm_tb_report::check(v == dc0, $sformatf("bw abort: ring 0 DONE_COUNT %0d, expected %0d", v, dc0
                         ));
    env.regs.rd(REG_IRQ_STATUS, irq);
    env.regs.rd(REG_RING_ERR, rerr);
    vtm_tb_report::check(
        irq[IRQ_JOB_ERR] && rerr[0], $sformatf(
        "bw abort: IRQ_STATUS 0x%08h RING_ERR 0x%08h, expected JOB_ERR and ring 0", irq, rerr));
    repeat (200) @(env.ctl.cb);
    vtm_tb_report::check(beats[0] == b_wait, $sformatf(
                         "bw abort: the aborted ring moved %0d beats", beats[0] - b_wait));
    vtm_tb_report::check(!env.mem.was_written(da + 4 * DW_STATUS),
                         "bw abort: the aborted descriptor's status word was written");
    if (irq != 0) env.regs.wr(REG_IRQ_STATUS, irq);
    if (rerr != 0) env.regs.wr(REG_RING_ERR, rerr);
    env.regs.rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    bw_set(0, 1'b0, 0, Burst);
  endtask

  virtual task body();
    vtm_job q[$];
    start_monitor();
    bw_ring(0, 4, 1);
    bw_ring(1, 4, 1);
    q.push_back(bw_job(1, cfg.testchip ? 8000 : 20000, 12));
    env.seq.submit(1, q);
    drain_phase();
    abort_phase();
    // Ring 1 completes as the model predicts (polling: interrupts are off since the abort).
    finish_rings(RINGS_LIMIT'(2), 1'b0, 1_000_000);
    vtm_tb_report::check(stray_beats == 0, $sformatf(
                         "bw: %0d beats outside every ring's memory", stray_beats));
    min_jobs = DrainJobs + 2;
  endtask
endclass
