// vtm_test_base: common frame of every top-level test: configure, start the environment, reset,
// check identification, run the test body, final checks, verdict. A cycle watchdog fails the
// test when it runs longer than cfg.watchdog_cycles core cycles. The verdict is TEST PASSED
// only with no error, at least one check made and at least one job compared.
class vtm_test_base;
  string name;
  vtm_env env;
  vtm_tb_cfg cfg;
  int unsigned min_jobs = 1;
  longint unsigned watchdog_override = 0;
  // Internal handshakes of vtm_top (bound probe vtm_top_probe), set before body() runs.
  virtual vtm_top_probe_if probe;

  function new(string name_i, vtm_env env_i);
    name = name_i;
    env  = env_i;
    cfg  = env_i.cfg;
  endfunction

  // Adjust cfg (memory model knobs, watchdog) before the environment starts.
  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  // A ring of size descriptors in fresh memory, set up and enabled.
  task new_ring(int r, int unsigned size, int unsigned weight = 1);
    env.regs.ring_setup(r, env.alloc.alloc_ring(size), size, weight);
  endtask

  // Wait for the rings in mask as the model predicts, then compare their registers and the
  // interrupt status with the model.
  task finish_rings(bit [RINGS_LIMIT-1:0] mask, bit use_irq = 1,
                    longint unsigned max_cycles = 400_000);
    env.regs.wait_rings(mask, use_irq, max_cycles);
    env.regs.checkpoint(mask);
  endtask

  // A random job with the requested sizes (0 / -1: random), placed in memory.
  function vtm_job sized_job(int unsigned nt, int unsigned nr, int modu, int unsigned k,
                             int unsigned count, bit unaligned = 0, bit cross4k = 0);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = nt;
    j.want_nr = nr;
    j.want_modu = modu;
    j.want_k = k;
    j.want_count = count;
    env.seq.rand_job(j);
    env.seq.place(j, unaligned, cross4k);
    return j;
  endfunction

  // A test of the rotation replay needs its probes (replay builds only); it fails without them.
  function bit need_replay();
    vtm_tb_report::check(env.recmon.active(), $sformatf(
                         {
                           "%s: the rotation replay probes are not bound ",
                           "(no vtm_rot_replay in the design, or REC_DEPTH unknown)"
                         },
                         name
                         ));
    return env.recmon.active();
  endfunction

  task watchdog();
    while (env.ctl.cycle < cfg.watchdog_cycles) repeat (1000) @(env.ctl.cb);
    vtm_tb_report::error(
        $sformatf("watchdog: test still running after %0d core cycles", cfg.watchdog_cycles));
    verdict();
  endtask

  task run();
    configure();
    if (watchdog_override != 0) cfg.watchdog_cycles = watchdog_override;
    vtm_tb_report::info($sformatf("%s on the %s configuration, seed %0d", name, cfg.name(), cfg.seed
                        ));
    fork
      watchdog();
    join_none
    env.start();
    env.reset_dut();
    probe = vtm_probe_pkg::top_vif;
    if (probe == null) begin
      vtm_tb_report::error("the probe vtm_top_probe is not bound into vtm_top");
      verdict();
    end
    env.regs.init_check();
    body();
    env.final_checks();
    verdict();
  endtask

  function void verdict();
    vtm_tb_report::info($sformatf(
                        {
                          "%s: %0d checks, %0d errors; ",
                          "%0d jobs and %0d vectors compared (%0d bytes), %0d ring checks, ",
                          "%0d interrupt latency checks"
                        },
                        name,
                        vtm_tb_report::checks,
                        vtm_tb_report::errors,
                        env.sb.n_jobs_checked,
                        env.sb.n_vec_checked,
                        env.sb.n_bytes_checked,
                        env.sb.n_ring_checks,
                        env.sb.n_irq_lat_checked
                        ));
    vtm_tb_report::info($sformatf(
                        {
                          "%s: AXI %0d read bursts, %0d write bursts; APB %0d transfers; ",
                          "%0d core cycles"
                        },
                        name,
                        env.axmon.n_ar,
                        env.axmon.n_aw,
                        env.apb.n_xfer,
                        env.ctl.cycle
                        ));
    if (env.sb.ber_bits > 0)
      vtm_tb_report::info($sformatf(
                          {
                            "%s: hard decisions of the LLRs: ",
                            "%0d of %0d bits differ from the transmitted bits (%0d LLRs of 0)"
                          },
                          name,
                          env.sb.ber_errs,
                          env.sb.ber_bits,
                          env.sb.ber_zero
                          ));
    if (vtm_tb_report::errors == 0 && vtm_tb_report::checks > 0 &&
        env.sb.n_jobs_checked >= min_jobs) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      if (env.sb.n_jobs_checked < min_jobs)
        $display(
            "ERROR: only %0d jobs compared, the test needs %0d", env.sb.n_jobs_checked, min_jobs
        );
      $display("TEST FAILED");
      $fatal(1, "%s failed", name);
    end
  endfunction
endclass
