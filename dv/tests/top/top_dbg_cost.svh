// top_dbg_cost: the throughput cost of the debug functions (requirements, throughput-cost
// target: enabling the trace and all counters costs no more than 1 % of throughput). The same
// job runs twice on ring 0 with a memory that never back-pressures: first with the counters
// stopped, the trace disabled and the capture idle; then with every counter running, the trace
// enabled in wrap mode with every event kind and ring passing the filter, and the capture armed
// on one of the job's vectors. The cycles from the doorbell's APB setup to the rise of
// irq_done_o are compared: enabled at most 1.01 times disabled. The job is 4x4 64-QAM, K = 10,
// 4,096 vectors, G = 4: every tile goes through a QR engine, so the trace sees more QR_DONE
// events per vector than with the G = 12 job of the throughput target, which
// top_dbg_cost_g12 runs; the report line says which job. Macro-cell configuration.
class top_dbg_cost extends top_dbg_base;
  function new(vtm_env env_i);
    super.new("top_dbg_cost", env_i);
    min_jobs = 2;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 2_000_000;
    cfg.no_backpressure();
  endfunction

  task run_job(vtm_job j, output longint unsigned cyc);
    vtm_job jobs[$];
    longint unsigned rises;
    longint unsigned t0;
    jobs.push_back(j);
    rises = env.irqmon.n_done_rise;
    env.seq.submit(0, jobs);
    t0 = env.regs.doorbell_cycle[0];
    while (env.irqmon.n_done_rise == rises && env.ctl.cycle - t0 < 1_000_000) @(env.ctl.cb);
    cyc = env.irqmon.last_done_rise - t0;
    finish_rings(RINGS_LIMIT'(1), 1);
  endtask

  virtual task body();
    vtm_job a;
    vtm_job b;
    longint unsigned c_off;
    longint unsigned c_on;
    bit [31:0] v;
    bit [31:0] tc;
    int unsigned k;
    k = (cfg.k_max >= 10) ? 10 : cfg.k_max;
    env.regs.set_irq_enable(4'b0001);
    new_ring(0, 4);
    a = dbg_job(4, 4, MOD_QAM64, k, 4, 4096, 1, 3);
    b = env.seq.new_job();
    b.copy_scalars(a);
    b.seed = a.seed;
    b.post_randomize();
    b.tag = a.tag;
    env.seq.place(b);
    // Everything disabled (the reset state).
    env.regs.rd_check(REG_CNT_CTRL, 0, "CNT_CTRL before the disabled run");
    env.regs.rd_check(REG_TRACE_CTRL, 0, "TRACE_CTRL before the disabled run");
    run_job(a, c_off);
    // Everything enabled (the trace fills and raises TRACE_FULL in IRQ_STATUS).
    env.sb.dbg_irq_allow = 2'b10;
    env.regs.wr(REG_TRACE_FILTER, 32'h00FF_FFFF);
    env.regs.wr(REG_TRACE_CTRL, 32'h7);
    dbg.cnt_ctrl(1, 1);
    env.regs.wr(REG_CAP_RING, 0);
    env.regs.wr(REG_CAP_TAG, {16'b0, b.tag[15:0]});
    env.regs.wr(REG_CAP_VEC, 32'(drng.range(0, b.count - 1)));
    env.regs.wr(REG_CAP_CTRL, 1);
    run_job(b, c_on);
    env.regs.rd(REG_TRACE_COUNT, tc);
    env.regs.rd(REG_CAP_STATUS, v);
    vtm_tb_report::check(tc > 0 && v[CAP_STATUS_DONE_BIT], $sformatf(
                         "enabled run: TRACE_COUNT %0d, CAP_STATUS 0x%08h (not enabled?)", tc, v));
    env.regs.rd(dbg.cnt_addr(CNT_CYCLES), v);
    vtm_tb_report::check(v >= c_on, $sformatf("enabled run: CYCLES %0d below the run's %0d", v, c_on
                         ));
    vtm_tb_report::info($sformatf(
                        {
                          "debug cost: %0dx%0d 64-QAM K=%0d %0d vectors G=%0d (not the G=12 job ",
                          "of the target): %0d cycles disabled, %0d enabled (%0.3f %%), limit 1 %%"
                        },
                        a.nr,
                        a.nt,
                        a.k,
                        a.count,
                        a.g,
                        c_off,
                        c_on,
                        100.0 * (real'(c_on) - real'(c_off)) / real'(c_off)
                        ));
    vtm_tb_report::check(real'(c_on) <= 1.01 * real'(c_off), $sformatf(
                         "debug cost: %0d cycles enabled, %0d disabled: above 1 %%", c_on, c_off));
    env.regs.wr(REG_TRACE_CTRL, 0);
    dbg.cnt_ctrl(0, 0);
  endtask
endclass
