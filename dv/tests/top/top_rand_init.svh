// top_rand_init: run from a random initial state (built with --x-initial unique, run with
// +verilator+rand+reset+2 and a fixed seed): after reset every register reads its reset
// value, no AXI transaction or interrupt appears until a ring is enabled, and jobs on every
// ring complete against the model.
class top_rand_init extends vtm_test_base;
  function new(vtm_env env_i);
    super.new("top_rand_init", env_i);
    min_jobs = 2;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  virtual task body();
    vtm_job jobs[$];
    env.regs.reset_values_check();
    env.wait_cycles(200);
    vtm_tb_report::check(env.axmon.n_ar == 0 && env.axmon.n_aw == 0,
                         "AXI transaction out of reset before a ring was enabled");
    vtm_tb_report::check(!env.irqmon.seen_done_high && !env.irqmon.seen_err_high,
                         "interrupt out of reset");
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      new_ring(r, 3);
      jobs.delete();
      jobs.push_back(env.seq.make());
      env.seq.submit(r, jobs);
    end
    finish_rings('1);
  endtask
endclass
