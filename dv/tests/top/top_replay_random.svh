// top_replay_random: the rotation replay in random traffic (both configurations), against the
// transaction model, with the record-entry monitor checking every tile command, replay vector
// and free pulse (vtm_rec_monitor):
// - rounds of random jobs on every ring with G drawn from 1 to 64 (one job in three from 1 to
//   4, single-tile groups, the others from 5 to 64, groups of two to sixteen tiles, last groups
//   cut short by the vector count), random sizes, K, flags and stride modes, moderate
//   back-pressure;
// - one job with G = 4,096 and 4,133 vectors (a group of one TILE_H and 1,023 TILE_Y tiles, then
//   a group of 37 vectors) on ring 0 while the other rings run random jobs;
// - twelve jobs back to back on one ring, one doorbell, each changing NT, constellation, K and G
//   from the job before it, so that they meet in the same pipeline.
// After each part, with every ring idle, every record entry and R store entry must be free.
class top_replay_random extends vtm_test_base;
  vtm_rng rng;
  int unsigned n_jobs;

  function new(vtm_env env_i);
    super.new("top_replay_random", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 8_000_000;
  endfunction

  function vtm_job rand_g_job(int unsigned count_max);
    vtm_job j;
    j = env.seq.new_job();
    // One job in three has single-tile groups (G of 4 or less), so that groups without a
    // record entry (entry 0 in their headers) run between the tiles of groups that hold one.
    j.want_g = rng.pct(33) ? rng.range(1, Y_PER_TILE) : rng.range(Y_PER_TILE + 1, 64);
    j.want_count = rng.range(1, count_max);
    j.want_flags23 = int'(rng.range(0, 1));  // single-step 0, capture random
    env.seq.rand_job(j);
    env.seq.place(j);
    n_jobs++;
    return j;
  endfunction

  task random_rounds(int unsigned rounds);
    vtm_job jobs[$];
    bit [RINGS_LIMIT-1:0] mask;
    int unsigned n;
    for (int unsigned round = 0; round < rounds; round++) begin
      mask = '0;
      if (round % 2 == 1) env.regs.set_llr_inv(~env.sb.llr_inv);
      for (int r = 0; r < int'(cfg.num_rings); r++) begin
        jobs.delete();
        n = rng.range(1, env.regs.ring_size[r] - 1);
        for (int unsigned i = 0; i < n; i++) jobs.push_back(rand_g_job(96));
        env.seq.submit(r, jobs);
        mask[r] = 1'b1;
      end
      finish_rings(mask, round % 2 == 0);
    end
    env.recmon.check_drained("after the random rounds");
  endtask

  task big_group();
    vtm_job j;
    vtm_job jobs[$];
    bit [RINGS_LIMIT-1:0] mask;
    j = env.seq.new_job();
    j.want_nt = 2;
    j.want_nr = 2;
    j.want_modu = MOD_QPSK;
    j.want_k = 2;
    j.want_g = 4096;
    j.want_count = 4096 + 37;
    j.want_flags = 3;
    env.seq.rand_job(j);
    env.seq.place(j);
    n_jobs++;
    jobs.push_back(j);
    vtm_tb_report::info($sformatf("G = 4096 job: %s", j.sprint()));
    env.seq.submit(0, jobs);
    mask = 8'h01;
    for (int r = 1; r < int'(cfg.num_rings); r++) begin
      jobs.delete();
      for (int unsigned i = 0; i < 3 && i + 1 < env.regs.ring_size[r]; i++)
      jobs.push_back(rand_g_job(64));
      env.seq.submit(r, jobs);
      mask[r] = 1'b1;
    end
    finish_rings(mask, 1'b1, 2_000_000);
    env.recmon.check_drained("after the G = 4096 job");
  endtask

  task back_to_back();
    vtm_job j;
    vtm_job prev;
    vtm_job jobs[$];
    int unsigned nt;
    int unsigned modu;
    int unsigned k;
    int unsigned g;
    new_ring(0, 16);
    prev = null;
    for (int unsigned i = 0; i < 12; i++) begin
      // Every one of NT, constellation, K and G differs from the job before.
      do begin
        nt   = rng.range(1, 4);
        modu = rng.range(0, cfg.mod_max);
        k    = rng.range(1, cfg.k_max);
        g    = rng.range(1, 24);
      end while (prev != null &&
                 (nt == prev.nt || modu == prev.modu || k == prev.k || g == prev.g));
      j = env.seq.new_job();
      j.want_nt = nt;
      j.want_nr = rng.range(nt, 4);
      j.want_modu = int'(modu);
      j.want_k = k;
      j.want_g = g;
      j.want_count = rng.range(g, 3 * g + 8);
      env.seq.rand_job(j);
      env.seq.place(j);
      n_jobs++;
      jobs.push_back(j);
      prev = j;
    end
    env.seq.submit(0, jobs);
    finish_rings(8'h01);
    env.recmon.check_drained("after the back-to-back jobs");
  endtask

  virtual task body();
    if (!need_replay()) return;
    rng = new(64'(cfg.seed) * 64'd733 + 64'd5);
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(cfg.num_rings); r++) new_ring(r, rng.range(3, 6), rng.range(0, 3));
    random_rounds(cfg.testchip ? 6 : 3);
    big_group();
    back_to_back();
    min_jobs = n_jobs;
    vtm_tb_report::info($sformatf("%0d jobs; %s", n_jobs, env.recmon.figures()));
    vtm_tb_report::check(env.recmon.n_tile_y > 1024 && env.recmon.n_rep_vec > 4096, $sformatf(
                         "only %0d TILE_Y tiles and %0d replay vectors seen",
                         env.recmon.n_tile_y,
                         env.recmon.n_rep_vec
                         ));
  endtask
endclass
