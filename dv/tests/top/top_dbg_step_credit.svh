// top_dbg_step_credit: the held single-step credit of the register chapter (ring CTRL.STEP: "a
// STEP written while no tile waits is held as one credit"; "dispatch one more tile in
// single-step mode (one held credit)"). Tiles dispatched are counted at vtm_top's tile command
// handshake (bound probe), per ring. Ring 0 in single-step mode (CTRL.STEP_MODE = 1, so that
// the ring is in single-step mode also while it has no job), jobs with descriptor flag 3, T
// tiles each:
// 1. ring idle (enabled, no job): one STEP; then a job: exactly one tile is dispatched on the
//    held credit without a further STEP, then exactly one more per STEP write;
// 2. between tiles: one STEP as soon as the previous job's last tile is dispatched, while that
//    job is still in flight (no tile waits); the next job dispatches exactly one tile on it,
//    then one per STEP;
// 3. ring idle, two STEP writes: one credit only, so exactly one tile goes before the next STEP.
// After each STEP (or doorbell) the test waits 3,000 cycles, ample for a tile command; the job
// completes bit-exact after its last tile. Where a count is short (no credit held) the test
// writes the missing STEPs so that the job still completes, and fails. Then, with STEP_MODE 0,
// a job without the flag runs through without STEP writes. Not checked: a STEP written while
// STEP_MODE is 0 and the ring has no job (the register map does not say whether the ring is
// in single-step mode then). Both configurations.
class top_dbg_step_credit extends top_dbg_base;
  int unsigned n_tile;  // tile commands of ring 0
  bit [7:0] ctrl0;  // ring 0 CTRL byte 0 kept by every write: ENABLE, STEP_MODE as set

  function new(vtm_env env_i);
    super.new("top_dbg_step_credit", env_i);
    min_jobs = 4;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  task monitor();
    bit [QR_LIMIT-1:0] hs;
    forever begin
      @(negedge env.ctl.clk_i);
      hs = probe.jm_tb_cmd_valid & probe.jm_tb_cmd_ready;
      if (hs != 0 && probe.jm_tb_cmd.hdr.ring == 0) n_tile++;
    end
  endtask

  task step();
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), ctrl0 | 8'h10});
  endtask

  task set_ctrl(bit [7:0] v);
    ctrl0 = v;
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), ctrl0});
  endtask

  // n_pre STEP writes while ring 0 has no tile waiting, then a flag-3 job stepped to its end;
  // with step_after, one more STEP as soon as its last tile is dispatched (held for the next).
  task credit_case(int unsigned n_pre, bit step_after, int unsigned held, string what);
    vtm_job j;
    vtm_job jobs[$];
    int unsigned base;
    int unsigned ntiles;
    int unsigned prev;
    longint unsigned t0;
    for (int i = 0; i < int'(n_pre); i++) begin
      step();
      env.wait_cycles(200);
    end
    j = dbg_job(0, 0, -1, 0, drng.range(1, 2), drng.range(5, 8), 2);
    ntiles = tiles_of(j);
    env.wait_cycles(1000);
    base = n_tile;
    jobs.push_back(j);
    env.seq.submit(0, jobs);
    env.wait_cycles(3000);
    vtm_tb_report::check(n_tile - base == 1, $sformatf(
                         {
                           "%s: %0d tiles dispatched on the held credit before any further STEP, ",
                           "expected 1 (%0d STEP written while no tile waited; job of %0d tiles)"
                         },
                         what,
                         n_tile - base,
                         n_pre + held,
                         ntiles
                         ));
    for (int n = 2; n <= int'(ntiles); n++) begin
      prev = n_tile;
      step();
      if (n == int'(ntiles) && step_after) begin
        t0 = env.ctl.cycle;
        while (n_tile - base < ntiles && env.ctl.cycle - t0 < 3000) @(env.ctl.cb);
        step();
      end
      env.wait_cycles(3000);
      vtm_tb_report::check(
          n_tile - prev == 1, $sformatf(
          "%s: STEP %0d dispatched %0d tiles, expected 1", what, n - 1, n_tile - prev));
      env.regs.rd_check(env.regs.rreg(0, RR_STATE), RING_RUNNING, {what, ": ring 0 STATE"});
    end
    // A short count: the missing STEPs, so that the job completes.
    for (int n = 0; n < 8 && n_tile - base < ntiles; n++) begin
      step();
      env.wait_cycles(3000);
    end
    vtm_tb_report::check(
        n_tile - base == ntiles, $sformatf(
        "%s: %0d tiles dispatched in all, the job has %0d", what, n_tile - base, ntiles));
    finish_rings(RINGS_LIMIT'(1), 0, 100_000);
  endtask

  virtual task body();
    vtm_job jobs[$];
    fork
      monitor();
    join_none
    new_ring(0, 4);
    set_ctrl(8'h09);
    env.regs.rd_check(env.regs.rreg(0, RR_STATE), RING_RUNNING, "ring 0 STATE in step mode");
    credit_case(1, 1, 0, "STEP with the ring idle");
    // The STEP written after the previous job's last tile found no tile waiting.
    credit_case(0, 0, 1, "STEP between tiles of two jobs");
    credit_case(2, 0, 0, "two STEPs with the ring idle");
    // Without the flag and STEP_MODE the ring needs no STEP.
    set_ctrl(8'h01);
    jobs.push_back(dbg_job(0, 0, -1, 0, 1, 6, 0));
    env.seq.submit(0, jobs);
    finish_rings(RINGS_LIMIT'(1), 0, 100_000);
  endtask
endclass
