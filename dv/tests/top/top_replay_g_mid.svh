// top_replay_g_mid: groups of 65 to 4,095 subcarriers per H (descriptor chapter, G; job
// manager, TILE_H and TILE_Y tiles; rotation replay), between the sizes that top_replay_random
// draws (1 to 64) and its G = 4,096 job. Ring 0 runs, one after the other: G = 65 with two
// whole groups and a group of 3, G = 100 with a last group of one vector (a TILE_H tile of one
// vector), G = 257 with one whole group and a part, G = 1,000 cut short after 1,003 vectors,
// and G = 4,095 (the largest G below 4,096) with 4,097 vectors (a last group of 2); the other
// ring runs jobs with G drawn from 65 to 300 at the same time. Small sizes keep the vector
// count affordable. Checked: every LLR, status word and ring register against the model, the
// record-entry monitor on every tile command, replay vector and free pulse, and every record
// and R store entry free afterwards. Fixed seed.
class top_replay_g_mid extends vtm_test_base;
  vtm_rng rng;
  int unsigned n_jobs;

  function new(vtm_env env_i);
    super.new("top_replay_g_mid", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  function vtm_job g_job(int unsigned g, int unsigned count, int unsigned nt, int unsigned nr,
                         int modu, int unsigned k);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = nt;
    j.want_nr = nr;
    j.want_modu = modu;
    j.want_k = k;
    j.want_g = g;
    j.want_count = count;
    j.want_flags = 3;
    env.seq.rand_job(j);
    env.seq.place(j);
    n_jobs++;
    vtm_tb_report::info($sformatf("G = %0d job: %s", g, j.sprint()));
    return j;
  endfunction

  virtual task body();
    vtm_job q0[$];
    vtm_job q1[$];
    int unsigned g;
    bit two;
    if (!need_replay()) return;
    rng = new(64'(cfg.seed) * 64'd977 + 64'd13);
    two = cfg.num_rings > 1;
    env.regs.set_irq_enable(4'b0011);
    new_ring(0, 8);
    if (two) new_ring(1, 8);
    q0.push_back(g_job(65, 2 * 65 + 3, 2, 2, MOD_QAM16, 2));
    q0.push_back(g_job(100, 101, 3, 4, MOD_QPSK, 3));
    q0.push_back(g_job(257, 257 + 20, 1, 2, MOD_QAM64, 4));
    q0.push_back(g_job(1000, 1003, 1, 1, MOD_QPSK, 1));
    q0.push_back(g_job(4095, 4097, 1, 1, MOD_QPSK, 1));
    env.seq.submit(0, q0);
    if (two) begin
      for (int i = 0; i < 3; i++) begin
        g = rng.range(65, 300);
        q1.push_back(
            g_job(
            g, rng.range(g / 2, g + 40), rng.range(1, 2), 2, int'(rng.range(0, 1)), rng.range(1, 2)
            ));
      end
      env.seq.submit(1, q1);
    end
    finish_rings(two ? 8'h03 : 8'h01, 1'b1, 2_500_000);
    env.recmon.check_drained("after the G = 65 .. 4095 jobs");
    min_jobs = n_jobs;
    vtm_tb_report::info($sformatf("%0d jobs; %s", n_jobs, env.recmon.figures()));
    vtm_tb_report::check(env.recmon.n_tile_y > 1000, $sformatf(
                         "only %0d TILE_Y tiles seen", env.recmon.n_tile_y));
  endtask
endclass
