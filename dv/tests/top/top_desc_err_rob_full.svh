// top_desc_err_rob_full: corner case of the requirements, a read error on a descriptor in the
// middle of a ring while the reorder buffer is full (macro-cell configuration). Ring 0 of five
// jobs: job 1 (4 vectors) and job 2 (4 x 4 64-QAM, K = 4, 512 vectors) are submitted; once job
// 1 has completed, the memory stops taking W beats (WREADY low) so that job 2's vectors fill the
// reorder buffer. The reorder occupancy is counted from vtm_top's distributor-to-lane valids
// (a slot taken per vector) and the reorder buffer's free pulses (a slot returned). When all
// REORDER_DEPTH slots are taken, descriptors 3 to 5 are written with a SLVERR window on
// descriptor 3 and the doorbell is rung; the write channel is released once the descriptor's
// read burst has returned. Checks:
// - the AR of descriptor 3 and its error beats come while the reorder buffer is full;
// - jobs 1 and 2 complete ST_OK with the model's LLRs; the ring halts with ERR_CODE ST_DESC_ERR,
//   ERR_ADDR descriptor 3, CONS 2 (model and scoreboard, ring checkpoint);
// - descriptors 4 and 5 are not read while the ring is halted;
// - with the window removed and the ring re-enabled, jobs 3 to 5 complete ST_OK.
class top_desc_err_rob_full extends vtm_test_base;
  // Monitor state
  int rob_used;  // reorder slots taken (vectors dispatched to lanes and not yet released)
  int rob_max;
  longint unsigned n_full_cycles;
  vtm_addr_t d3;  // descriptor addresses watched on the AR channel
  vtm_addr_t d4;
  vtm_addr_t d5;
  bit watch;
  bit d3_ar_seen;
  bit d3_ar_full;
  bit d3_err_seen;
  bit d3_err_full;
  bit d3_done;
  int unsigned n_d45_ar;
  bit [AXI_RID_W-1:0] d3_id;

  function new(vtm_env env_i);
    super.new("top_desc_err_rob_full", env_i);
    min_jobs = 5;
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 800_000;
  endfunction

  task monitor();
    int unsigned n_in;
    bit freed;
    bit full;
    vtm_addr_t a;
    forever begin
      @(negedge env.ctl.clk_i);
      n_in  = $countones(probe.dist_lane_valid);
      freed = probe.rob_dist_free;
      full  = (rob_used == int'(cfg.reorder_depth));
      if (full) n_full_cycles++;
      if (watch && env.axi_vif.arvalid && env.axi_vif.arready) begin
        a = env.axi_vif.araddr;
        if (a >= d3 && a < d3 + 64) begin
          d3_ar_seen = 1'b1;
          d3_ar_full = full;
          d3_id = env.axi_vif.arid;
        end
        if (a >= d4 && a < d5 + 64) n_d45_ar++;
      end
      if (watch && d3_ar_seen && !d3_done && env.axi_vif.rvalid && env.axi_vif.rready &&
          env.axi_vif.rid == d3_id) begin
        if (env.axi_vif.rresp[1]) begin
          if (!d3_err_seen) d3_err_full = full;
          else d3_err_full &= full;
          d3_err_seen = 1'b1;
        end
        if (env.axi_vif.rlast) d3_done = 1'b1;
      end
      rob_used += int'(n_in) - int'(freed);
      if (rob_used > rob_max) rob_max = rob_used;
      if (rob_used < 0 || rob_used > int'(cfg.reorder_depth))
        vtm_tb_report::error(
            $sformatf(
            "reorder occupancy %0d outside 0 .. %0d (monitor)", rob_used, cfg.reorder_depth));
    end
  endtask

  function vtm_job mk(int unsigned count, int modu = -1, int unsigned k = 0);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = 4;
    j.want_nr = 4;
    j.want_modu = modu;
    j.want_k = k;
    j.want_g = Y_PER_TILE;
    j.want_count = count;
    j.want_flags = 3;
    j.want_compact = 1;
    env.seq.rand_job(j);
    env.seq.place(j);
    return j;
  endfunction

  virtual task body();
    vtm_job q[$];
    bit [31:0] dc;
    bit [31:0] cons;
    bit [31:0] st;
    longint unsigned t0;
    if (cfg.testchip) begin
      vtm_tb_report::error("top_desc_err_rob_full: written for the macro-cell configuration");
      return;
    end
    env.regs.set_irq_enable(4'b0011);
    fork
      monitor();
    join_none
    new_ring(0, 8);
    d3 = env.regs.desc_addr(0, 2);
    d4 = env.regs.desc_addr(0, 3);
    d5 = env.regs.desc_addr(0, 4);
    q.push_back(mk(4, MOD_QPSK, 2));
    q.push_back(mk(512, MOD_QAM64, 4));
    env.seq.submit(0, q);
    // Job 1 complete (its status word answered), job 2 streaming.
    t0 = env.ctl.cycle;
    do begin
      env.regs.rd(env.regs.rreg(0, RR_DONE_COUNT), dc);
      env.sb.on_done_count(0, dc);
    end while (dc < 1 && env.ctl.cycle - t0 < 50_000);
    vtm_tb_report::check(
        dc == 1, $sformatf(
        "job 1 not complete after %0d cycles (DONE_COUNT %0d)", env.ctl.cycle - t0, dc));
    // Stop the write channel; wait for the reorder buffer to fill.
    cfg.wready_pct = 0;
    t0 = env.ctl.cycle;
    while (rob_used < int'(cfg.reorder_depth) && env.ctl.cycle - t0 < 50_000) @(env.ctl.cb);
    vtm_tb_report::info($sformatf(
                        "reorder buffer: %0d of %0d slots taken at cycle %0d",
                        rob_used,
                        cfg.reorder_depth,
                        env.ctl.cycle
                        ));
    vtm_tb_report::check(rob_used == int'(cfg.reorder_depth), $sformatf(
                         "reorder buffer never full with the write channel stopped (%0d of %0d)",
                         rob_used,
                         cfg.reorder_depth
                         ));
    // Descriptors 3 to 5, descriptor 3 unreadable.
    env.sb.add_window(d3, 64, 1'b0, AXI_RESP_SLVERR);
    env.cov.sample_err(1, AXI_RESP_SLVERR);
    watch = 1'b1;
    q.delete();
    for (int n = 0; n < 3; n++) q.push_back(mk(8));
    env.seq.submit(0, q);
    t0 = env.ctl.cycle;
    while (!d3_done && env.ctl.cycle - t0 < 20_000) @(env.ctl.cb);
    repeat (20) @(env.ctl.cb);
    vtm_tb_report::info($sformatf(
                        {
                          "descriptor 3: AR seen %0d (reorder full %0d), ",
                          "error beats %0d (reorder full at each %0d), ",
                          "%0d cycles with the reorder buffer full"
                        },
                        d3_ar_seen,
                        d3_ar_full,
                        d3_err_seen,
                        d3_err_full,
                        n_full_cycles
                        ));
    vtm_tb_report::check(
        d3_ar_seen && d3_err_seen && d3_done, $sformatf(
        "descriptor 3 read: AR %0d, error beat %0d, last beat %0d", d3_ar_seen, d3_err_seen, d3_done
        ));
    vtm_tb_report::check(
        d3_ar_full && d3_err_full,
        "descriptor 3 read (AR and error beats) not entirely while the reorder buffer was full");
    // Release the write channel: job 2 completes, the ring halts at descriptor 3.
    cfg.wready_pct = 100;
    finish_rings(8'h01);
    env.regs.rd(env.regs.rreg(0, RR_CONS), cons);
    env.regs.rd(env.regs.rreg(0, RR_STATE), st);
    vtm_tb_report::check(
        cons == 2 && st == RING_HALTED, $sformatf(
        "ring 0 after the descriptor error: CONS %0d STATE %0d, expected 2 and HALTED", cons, st));
    vtm_tb_report::check(
        n_d45_ar == 0, $sformatf(
        "descriptors 4 and 5 read %0d times while the ring halted at descriptor 3", n_d45_ar));
    // Descriptor readable again, ring re-enabled: jobs 3 to 5 complete.
    watch = 1'b0;
    env.sb.clear_windows();
    env.regs.ring_enable(0);
    finish_rings(8'h01);
    env.regs.rd(env.regs.rreg(0, RR_DONE_COUNT), dc);
    vtm_tb_report::check(dc == 5, $sformatf(
                         "ring 0: DONE_COUNT %0d after the restart, expected 5", dc));
    vtm_tb_report::info(
        $sformatf("reorder buffer: largest occupancy %0d of %0d", rob_max, cfg.reorder_depth));
  endtask
endclass
