// top_throughput: the throughput target of the performance chapter, in the macro-cell
// configuration, against a memory that answers at exactly 40 cycles with no back-pressure:
// 4 x 4 64-QAM, K = 10, one job of 4,096 vectors with 12 subcarriers per H (G = 12: each group
// one TILE_H tile through a QR engine and two TILE_Y tiles through its rotation replay).
// Measured, in core cycles: the lanes' intake rate (vectors entering the four lanes, from the
// first vector taken by a lane to the last, from vtm_top's distributor-to-lane valids through
// the bound probe), the job's doorbell (setup phase of the PROD write) to interrupt time per
// vector, and the AXI read and write data utilisation (R and W beats per cycle of the same
// window, and the beats per vector times the target rate of 0.4 vectors per cycle). Each figure
// is printed beside its target; the test fails when one is missed: the job must complete ST_OK
// with the lanes taking one vector every 2.5 cycles or faster, read utilisation below 60 % and
// write utilisation below 75 % (the larger of the measured and the at-target figure). The
// results are checked against the model by the scoreboard. Macro-cell configuration only.
class top_throughput extends vtm_test_base;
  localparam int unsigned NumVec = 4096;
  real target_cpv = 2.5;
  real target_rd = 60.0;
  real target_wr = 75.0;
  // Lane intake seen by lane_monitor
  bit mon_on;
  longint unsigned lane_n;
  longint unsigned lane_first;
  longint unsigned lane_last;

  function new(vtm_env env_i);
    super.new("top_throughput", env_i);
    min_jobs = 1;
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 600_000;
  endfunction

  // Counts the vectors the distributor hands to the lanes (one-hot valid, one per cycle).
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

  // One 4,096-vector job with g subcarriers per H on ring r; figures printed and checked.
  task measure(int r, int unsigned g);
    vtm_job j;
    vtm_job jobs[$];
    vtm_addr_t da;
    longint unsigned t0;
    longint unsigned t1;
    bit [31:0] code;
    bit [31:0] dc;
    bit [31:0] st;
    real cpv_job;
    real cpv_lane;
    real rd_bpv;
    real wr_bpv;
    real rd_meas;
    real wr_meas;
    real rd_tgt;
    real wr_tgt;
    real rd_util;
    real wr_util;
    string what;
    what = $sformatf("4x4 64-QAM K=10 G=%0d, %0d vectors", g, NumVec);
    j = env.seq.new_job();
    j.want_nt = 4;
    j.want_nr = 4;
    j.want_modu = MOD_QAM64;
    j.want_k = 10;
    j.want_g = g;
    j.want_count = NumVec;
    j.want_flags = 3;
    j.want_compact = 1;
    env.seq.rand_job(j);
    env.seq.place(j);
    jobs.push_back(j);
    new_ring(r, 4);
    da = env.regs.desc_addr(r, env.regs.ring_prod[r]);
    lane_n = 0;
    mon_on = 1'b1;
    env.axmon.util_start();
    env.seq.submit(r, jobs);
    t0 = env.regs.doorbell_cycle[r];
    while (!((env.irqmon.done_q && env.irqmon.last_done_rise > t0) ||
             (env.irqmon.err_q && env.irqmon.last_err_rise > t0)) &&
           env.ctl.cycle - t0 < 200_000)
      @(env.ctl.cb);
    t1 = env.ctl.cycle;
    env.axmon.util_stop();
    mon_on = 1'b0;
    finish_rings(8'(1 << r));
    env.regs.rd(env.regs.rreg(r, RR_ERR_CODE), code);
    env.regs.rd(env.regs.rreg(r, RR_DONE_COUNT), dc);
    st = env.mem.read32(da + 4 * DW_STATUS);
    vtm_tb_report::info($sformatf(
                        "throughput %s: ring %0d DONE_COUNT %0d ERR_CODE %0d, status %0d",
                        what,
                        r,
                        dc,
                        code,
                        st[3:0]
                        ));
    vtm_tb_report::check(dc == 1 && code == 0 && st[3:0] == ST_OK, $sformatf(
                         {
                           "throughput %s: the job did not complete ST_OK ",
                           "(status %0d, ERR_CODE %0d): no figure against the targets"
                         },
                         what,
                         st[3:0],
                         code
                         ));
    if (!(dc == 1 && code == 0 && st[3:0] == ST_OK)) return;
    cpv_job  = real'(t1 - t0) / real'(NumVec);
    cpv_lane = (lane_n > 1) ? real'(lane_last - lane_first) / real'(lane_n - 1) : 1.0e9;
    rd_bpv   = real'(env.axmon.util_r) / real'(NumVec);
    wr_bpv   = real'(env.axmon.util_w) / real'(NumVec);
    rd_meas  = 100.0 * real'(env.axmon.util_r) / real'(env.axmon.util_cycles);
    wr_meas  = 100.0 * real'(env.axmon.util_w) / real'(env.axmon.util_cycles);
    rd_tgt   = 100.0 * rd_bpv / target_cpv;
    wr_tgt   = 100.0 * wr_bpv / target_cpv;
    rd_util  = (rd_meas > rd_tgt) ? rd_meas : rd_tgt;
    wr_util  = (wr_meas > wr_tgt) ? wr_meas : wr_tgt;
    vtm_tb_report::info($sformatf(
                        {
                          "throughput %s: lanes took %0d vectors in %0d cycles ",
                          "(first at cycle %0d): %.3f cycles/vector (target 2.5 or less)"
                        },
                        what,
                        lane_n,
                        lane_last - lane_first,
                        lane_first,
                        cpv_lane
                        ));
    vtm_tb_report::info($sformatf(
                        {
                          "throughput %s: doorbell to interrupt %0d cycles: ",
                          "%.3f cycles/vector (information)"
                        },
                        what,
                        t1 - t0,
                        cpv_job
                        ));
    vtm_tb_report::info($sformatf(
                        {
                          "throughput %s: AXI read %0d beats, %.3f beats/vector, ",
                          "%.1f %% of %0d cycles, %.1f %% at the target rate (target below 60 %%)"
                        },
                        what,
                        env.axmon.util_r,
                        rd_bpv,
                        rd_meas,
                        env.axmon.util_cycles,
                        rd_tgt
                        ));
    vtm_tb_report::info($sformatf(
                        {
                          "throughput %s: AXI write %0d beats, %.3f beats/vector, ",
                          "%.1f %% of %0d cycles, %.1f %% at the target rate (target below 75 %%)"
                        },
                        what,
                        env.axmon.util_w,
                        wr_bpv,
                        wr_meas,
                        env.axmon.util_cycles,
                        wr_tgt
                        ));
    vtm_tb_report::check(
        lane_n == NumVec, $sformatf(
        "throughput %s: %0d vectors entered the lanes, the job has %0d", what, lane_n, NumVec));
    vtm_tb_report::check(cpv_lane <= target_cpv, $sformatf(
                         "throughput %s: %.3f cycles/vector, target 2.5", what, cpv_lane));
    vtm_tb_report::check(
        rd_util < target_rd, $sformatf(
        "throughput %s: read utilisation %.1f %%, target below 60 %%", what, rd_util));
    vtm_tb_report::check(
        wr_util < target_wr, $sformatf(
        "throughput %s: write utilisation %.1f %%, target below 75 %%", what, wr_util));
  endtask

  virtual task body();
    if (cfg.testchip) begin
      vtm_tb_report::error("top_throughput: the target is stated for the macro-cell configuration");
      return;
    end
    env.regs.set_irq_enable(4'b0011);
    fork
      lane_monitor();
    join_none
    measure(0, 12);
  endtask
endclass
