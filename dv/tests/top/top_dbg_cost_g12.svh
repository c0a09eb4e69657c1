// top_dbg_cost_g12: the throughput cost target of the requirements (enabling the trace and all
// counters costs no more than 1 % of throughput), on the throughput target's job: macro-cell
// configuration, 4 x 4 64-QAM, K = 10, one job of 4,096 vectors with 12 subcarriers per H,
// against a memory that answers at exactly 40 cycles with no back-pressure (the job and memory
// of top_throughput). The job runs twice on ring 0, with the same sizes, data and bus-beat
// alignment of its buffers: first with the counters stopped, the trace disabled, the capture
// idle (the reset state) and descriptor flag 2 (capture) clear; then with every counter
// running, the trace enabled in wrap mode with every event kind and ring passing the filter,
// flag 2 set and the capture armed on one of the job's vectors.
// Two figures per run, from the testbench's own observation: the cycles from the doorbell's APB
// setup phase to the rise of irq_done_o, and the lanes' intake (vectors entering the four lanes
// at vtm_top's distributor-to-lane valids, first to last, as top_throughput measures the
// throughput). Each enabled figure must be at most 1.01 times the disabled one. The enabled run
// must have recorded trace entries, captured its vector and counted its cycles (else the debug
// functions were not on). Both jobs are bit-exact against the model (scoreboard).
class top_dbg_cost_g12 extends top_dbg_base;
  localparam int unsigned NumVec = 4096;
  bit mon_on;
  longint unsigned lane_n;
  longint unsigned lane_first;
  longint unsigned lane_last;

  function new(vtm_env env_i);
    super.new("top_dbg_cost_g12", env_i);
    min_jobs = 2;
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  task lane_monitor();
    int unsigned n;
    forever begin
      @(negedge env.ctl.clk_i);
      if (!mon_on) continue;
      n = $countones(probe.dist_lane_valid);
      if (n != 0) begin
        if (lane_n == 0) lane_first = env.ctl.cycle;
        lane_last = env.ctl.cycle;
        lane_n += n;
      end
    end
  endtask

  // One run: doorbell-to-interrupt cycles and the lanes' intake span (first to last vector).
  task run_job(vtm_job j, output longint unsigned cyc, output longint unsigned span);
    vtm_job jobs[$];
    longint unsigned rises;
    longint unsigned t0;
    jobs.push_back(j);
    lane_n = 0;
    mon_on = 1;
    rises  = env.irqmon.n_done_rise;
    env.seq.submit(0, jobs);
    t0 = env.regs.doorbell_cycle[0];
    while (env.irqmon.n_done_rise == rises && env.ctl.cycle - t0 < 200_000) @(env.ctl.cb);
    mon_on = 0;
    cyc = env.irqmon.last_done_rise - t0;
    span = lane_last - lane_first;
    vtm_tb_report::check(env.irqmon.n_done_rise > rises, $sformatf(
                         "%s: no done interrupt within 200000 cycles", j.label));
    vtm_tb_report::check(
        lane_n == NumVec, $sformatf(
        "%s: %0d vectors entered the lanes, the job has %0d", j.label, lane_n, NumVec));
    finish_rings(RINGS_LIMIT'(1), 1);
  endtask

  function void report(string what, longint unsigned off, longint unsigned on);
    real pct;
    pct = 100.0 * (real'(on) - real'(off)) / real'(off);
    vtm_tb_report::info($sformatf(
                        {
                          "debug cost (4x4 64-QAM K=10, %0d vectors, G=12, 40-cycle memory): ",
                          "%s %0d cycles disabled, %0d enabled (%0.3f %%), limit 1 %%"
                        },
                        NumVec,
                        what,
                        off,
                        on,
                        pct
                        ));
    vtm_tb_report::check(
        real'(on) <= 1.01 * real'(off), $sformatf(
        "debug cost: %s %0d cycles enabled, %0d disabled: above 1 %%", what, on, off));
  endfunction

  virtual task body();
    vtm_job a;
    vtm_job b;
    longint unsigned c_off;
    longint unsigned c_on;
    longint unsigned s_off;
    longint unsigned s_on;
    bit [31:0] v;
    bit [31:0] tc;
    if (cfg.testchip) begin
      vtm_tb_report::error(
          "top_dbg_cost_g12: the target is stated for the macro-cell configuration");
      return;
    end
    fork
      lane_monitor();
    join_none
    env.regs.set_irq_enable(4'b0001);
    new_ring(0, 4);
    a = dbg_job(4, 4, MOD_QAM64, 10, 12, NumVec, 0, 3);
    b = env.seq.new_job();
    b.copy_scalars(a);
    b.seed = a.seed;
    b.post_randomize();
    b.tag = a.tag;
    b.flag_capture = 1'b1;
    env.seq.place(b);
    // Everything disabled (the reset state).
    env.regs.rd_check(REG_CNT_CTRL, 0, "CNT_CTRL before the disabled run");
    env.regs.rd_check(REG_TRACE_CTRL, 0, "TRACE_CTRL before the disabled run");
    env.regs.rd_check(REG_CAP_STATUS, 0, "CAP_STATUS before the disabled run");
    run_job(a, c_off, s_off);
    // Everything enabled (the trace wraps and raises TRACE_FULL in IRQ_STATUS).
    env.sb.dbg_irq_allow = 2'b10;
    env.regs.wr(REG_TRACE_FILTER, 32'h00FF_FFFF);
    env.regs.wr(REG_TRACE_CTRL, 32'h7);
    dbg.cnt_ctrl(1, 1);
    env.regs.wr(REG_CAP_RING, 0);
    env.regs.wr(REG_CAP_TAG, {16'b0, b.tag[15:0]});
    env.regs.wr(REG_CAP_VEC, 32'(drng.range(0, b.count - 1)));
    env.regs.wr(REG_CAP_CTRL, 1);
    run_job(b, c_on, s_on);
    env.regs.rd(REG_TRACE_COUNT, tc);
    env.regs.rd(REG_CAP_STATUS, v);
    vtm_tb_report::check(tc > 0 && v[CAP_STATUS_DONE_BIT], $sformatf(
                         "enabled run: TRACE_COUNT %0d, CAP_STATUS 0x%08h (not enabled?)", tc, v));
    env.regs.rd(dbg.cnt_addr(CNT_CYCLES), v);
    vtm_tb_report::check(v >= c_on, $sformatf("enabled run: CYCLES %0d below the run's %0d", v, c_on
                         ));
    report("doorbell to interrupt", c_off, c_on);
    report("lane intake, first to last vector", s_off, s_on);
    env.regs.wr(REG_TRACE_CTRL, 0);
    dbg.cnt_ctrl(0, 0);
  endtask
endclass
