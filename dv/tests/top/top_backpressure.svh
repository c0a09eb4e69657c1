// top_backpressure: random jobs on two rings while the memory back-pressures every channel
// hard (ARREADY, AWREADY, WREADY low most of the time, RVALID and BVALID with gaps) and answers
// with a latency of 40 to 100 cycles, out of order and interleaved across IDs.
class top_backpressure extends vtm_test_base;
  function new(vtm_env env_i);
    super.new("top_backpressure", env_i);
    min_jobs = 30;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 4_000_000;
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.rd_jitter = 60;
    cfg.wr_jitter = 60;
    cfg.arready_pct = 25;
    cfg.awready_pct = 30;
    cfg.wready_pct = 35;
    cfg.rvalid_pct = 40;
    cfg.bvalid_pct = 30;
  endfunction

  virtual task body();
    vtm_job jobs[$];
    int unsigned nr_rings;
    nr_rings = (cfg.num_rings > 2) ? 2 : cfg.num_rings;
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(nr_rings); r++) new_ring(r, 5);
    for (int round = 0; round < 5; round++) begin
      for (int r = 0; r < int'(nr_rings); r++) begin
        jobs.delete();
        for (int n = 0; n < 4; n++) jobs.push_back(env.seq.make(round % 2 == 1, n == 2));
        env.seq.submit(r, jobs);
      end
      finish_rings((1 << nr_rings) - 1, round % 2 == 0, 1_000_000);
    end
  endtask
endclass
