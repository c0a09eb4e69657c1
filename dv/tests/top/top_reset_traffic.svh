// top_reset_traffic: both resets asserted while reads and writes are in flight on two rings and
// an APB transfer is in progress; then every register must read its reset value, the block must
// issue no AXI transaction and no interrupt until a ring is enabled, and a clean job on a ring
// set up again must complete against the model. The outputs of the jobs cut by the reset are
// don't-care; every other byte of memory must be untouched.
class top_reset_traffic extends vtm_test_base;
  function new(vtm_env env_i);
    super.new("top_reset_traffic", env_i);
    min_jobs = 2;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    int unsigned nr_rings;
    longint unsigned t0;
    longint unsigned n_ar;
    longint unsigned n_aw;
    bit [31:0] rdata;
    bit err;
    bit ok;
    nr_rings = (cfg.num_rings > 2) ? 2 : cfg.num_rings;
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(nr_rings); r++) begin
      new_ring(r, 4);
      jobs.delete();
      for (int n = 0; n < 3; n++) jobs.push_back(sized_job(0, 0, -1, 0, 100 + 20 * n));
      env.seq.submit(r, jobs);
    end
    // Wait for traffic in both directions.
    t0 = env.ctl.cycle;
    while (!(env.axmon.n_aw > 4 && env.axmon.rd_outstanding > 0 && env.axmon.wr_outstanding > 0)
           && env.ctl.cycle - t0 < 200_000)
      @(env.ctl.cb);
    vtm_tb_report::check(env.axmon.rd_outstanding > 0 && env.axmon.wr_outstanding > 0,
                         "no reads and writes in flight to reset under");
    vtm_tb_report::info($sformatf(
                        "reset with %0d reads and %0d writes outstanding",
                        env.axmon.rd_outstanding,
                        env.axmon.wr_outstanding
                        ));
    // Reset in the middle of an APB read.
    fork
      env.apb.xfer(1'b0, env.regs.rreg(0, RR_DONE_COUNT), 32'h0, rdata, err, ok);
      begin
        repeat (12) @(env.ctl.cb);
        env.reset_dut(30, 1'b1);
      end
    join
    // Reset values, no traffic, no interrupt.
    n_ar = env.axmon.n_ar;
    n_aw = env.axmon.n_aw;
    env.regs.init_check();
    env.regs.reset_values_check();
    vtm_tb_report::check(env.axmon.n_ar == n_ar && env.axmon.n_aw == n_aw,
                         "AXI transaction after reset with no ring enabled");
    vtm_tb_report::check(!env.irqmon.any_high(), "interrupt high after reset");
    // A clean job after the reset.
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(nr_rings); r++) begin
      new_ring(r, 4);
      jobs.delete();
      j = sized_job(4, 4, -1, 0, 24);
      jobs.push_back(j);
      env.seq.submit(r, jobs);
    end
    finish_rings((1 << nr_rings) - 1);
  endtask
endclass
