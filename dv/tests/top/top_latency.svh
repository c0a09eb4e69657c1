// top_latency: doorbell-to-interrupt latency of a single-vector job, against a memory that
// answers at exactly 40 cycles with no back-pressure, for every NT x NR x constellation of the
// configuration at K = 1 and K = K_MAX, and for every K at NT = NR = 4 with each constellation
// (the lane's latency grows with NT and with K; +LATENCY_ALL runs every NT x NR x
// constellation x K). Measured in core cycles from the setup phase of the APB write of PROD
// to the rising edge of irq_done_o (the job has "interrupt on done" and status write-back).
// Each measurement is printed; in the macro-cell configuration a latency above the 700-cycle
// target of the performance chapter fails the test (the target is stated for that
// configuration; the test-chip values are printed only).
class top_latency extends vtm_test_base;
  int unsigned target = 700;

  function new(vtm_env env_i);
    super.new("top_latency", env_i);
    min_jobs = 40;
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    vtm_job tmpl;
    longint unsigned lat;
    longint unsigned worst;
    longint unsigned t0;
    string worst_size;
    int unsigned n_miss;
    bit all;
    all = $test$plusargs("LATENCY_ALL");
    env.regs.set_irq_enable(4'b0001);
    new_ring(0, 4);
    worst  = 0;
    n_miss = 0;
    for (int unsigned nt = 1; nt <= 4; nt++)
      for (int unsigned nr = nt; nr <= 4; nr++)
        for (int unsigned m = 0; m <= cfg.mod_max; m++)
          for (int unsigned k = 1; k <= cfg.k_max; k++) begin
            if (!all && k != 1 && k != cfg.k_max && !(nt == 4 && nr == 4)) continue;
            // One randomize() per NT x NR x constellation; the K sweep reuses its scalars.
            if (k == 1) begin
              tmpl = env.seq.new_job();
              tmpl.want_nt = nt;
              tmpl.want_nr = nr;
              tmpl.want_modu = m;
              tmpl.want_k = 1;
              tmpl.want_count = 1;
              tmpl.want_flags = 3;
              tmpl.want_compact = 1;
              env.seq.rand_job(tmpl);
            end
            j = env.seq.new_job();
            j.copy_scalars(tmpl);
            j.k = 5'(k);
            j.post_randomize();
            env.seq.place(j);
            jobs.delete();
            jobs.push_back(j);
            vtm_tb_report::check(!env.irqmon.done_q, "irq_done_o high before the doorbell");
            env.seq.submit(0, jobs);
            t0 = env.regs.doorbell_cycle[0];
            while (!(env.irqmon.done_q && env.irqmon.last_done_rise > t0) &&
                   env.ctl.cycle - t0 < 20_000)
            @(env.ctl.cb);
            lat = env.irqmon.last_done_rise - t0;
            if (!(env.irqmon.done_q && env.irqmon.last_done_rise > t0)) lat = env.ctl.cycle - t0;
            vtm_tb_report::info($sformatf(
                                "latency %0dx%0d mod %0d K=%0d: %0d cycles", nr, nt, m, k, lat));
            if (lat > worst) begin
              worst = lat;
              worst_size = $sformatf("%0dx%0d mod %0d K=%0d", nr, nt, m, k);
            end
            if (lat > target) n_miss++;
            if (!cfg.testchip)
              vtm_tb_report::check(lat <= target, $sformatf(
                                   "latency %0d cycles for %0dx%0d mod %0d K=%0d, target %0d",
                                   lat,
                                   nr,
                                   nt,
                                   m,
                                   k,
                                   target
                                   ));
            env.regs.isr();
          end
    env.regs.wait_rings(8'h01, 1'b0, 20_000);
    env.regs.checkpoint(8'h01);
    vtm_tb_report::info($sformatf(
                        "latency: worst %0d cycles (%s), %0d sizes above %0d cycles",
                        worst,
                        worst_size,
                        n_miss,
                        target
                        ));
  endtask
endclass
