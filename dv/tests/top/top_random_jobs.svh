// top_random_jobs: random jobs over every NT x NR, constellation and K the configuration
// supports (the full cross of NT, constellation and K, NR random from NT to 4, and every
// NT x NR with every constellation), on every ring with small ring sizes (index wrap), several
// descriptors per doorbell, random G, vector counts, LLR scale and clip, flags (the capture flag,
// which the block ignores while capture is not built; never the single-step flag, since a job
// with it waits for STEP writes that this test does not make),
// stride modes, CTRL.LLR_INV changed between rounds, AXI_ATTR set to a non-reset value,
// completion alternately by interrupt and by polling, moderate back-pressure. Fixed seed.
class top_random_jobs extends vtm_test_base;
  function new(vtm_env env_i);
    super.new("top_random_jobs", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 6_000_000;
  endfunction

  virtual task body();
    int unsigned combo_nt[$];
    int unsigned combo_nr[$];
    int unsigned combo_mod[$];
    int unsigned combo_k[$];
    int unsigned idx[$];
    int unsigned tmp;
    int unsigned sw;
    int unsigned pos;
    int unsigned round;
    bit [RINGS_LIMIT-1:0] mask;
    vtm_job jobs[$];
    vtm_job j;
    vtm_rng rng;
    rng = new(64'(cfg.seed) * 64'd977 + 64'd3);
    // NT x constellation x K, NR random; then every NT x NR x constellation.
    for (int unsigned nt = 1; nt <= 4; nt++)
      for (int unsigned m = 0; m <= cfg.mod_max; m++)
        for (int unsigned k = 1; k <= cfg.k_max; k++) begin
          combo_nt.push_back(nt);
          combo_nr.push_back(rng.range(nt, 4));
          combo_mod.push_back(m);
          combo_k.push_back(k);
        end
    for (int unsigned nt = 1; nt <= 4; nt++)
      for (int unsigned nr = nt; nr <= 4; nr++)
        for (int unsigned m = 0; m <= cfg.mod_max; m++) begin
          combo_nt.push_back(nt);
          combo_nr.push_back(nr);
          combo_mod.push_back(m);
          combo_k.push_back(rng.range(1, cfg.k_max));
        end
    foreach (combo_nt[i]) idx.push_back(i);
    // Every job made here must come back compared (macro-cell 296, test-chip 78).
    min_jobs = idx.size();
    for (int i = idx.size() - 1; i > 0; i--) begin
      sw = rng.range(0, i);
      tmp = idx[i];
      idx[i] = idx[sw];
      idx[sw] = tmp;
    end
    env.regs.set_axi_attr(32'h0000_5A2F);
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(cfg.num_rings); r++) new_ring(r, rng.range(2, 6), rng.range(0, 3));
    pos   = 0;
    round = 0;
    while (pos < idx.size()) begin
      mask = '0;
      if (round % 3 == 1) env.regs.set_llr_inv(~env.sb.llr_inv);
      for (int r = 0; r < int'(cfg.num_rings) && pos < idx.size(); r++) begin
        jobs.delete();
        tmp = rng.range(1, env.regs.ring_size[r] - 1);
        for (int unsigned n = 0; n < tmp && pos < idx.size(); n++) begin
          j = env.seq.new_job();
          j.want_nt = combo_nt[idx[pos]];
          j.want_nr = combo_nr[idx[pos]];
          j.want_modu = int'(combo_mod[idx[pos]]);
          j.want_k = combo_k[idx[pos]];
          j.want_count = rng.range(1, 12);
          j.want_flags23 = int'(rng.range(0, 1));  // single-step 0, capture random
          env.seq.rand_job(j);
          env.seq.place(j);
          pos++;
          jobs.push_back(j);
        end
        env.seq.submit(r, jobs);
        mask[r] = 1'b1;
      end
      finish_rings(mask, round % 2 == 0);
      round++;
    end
    vtm_tb_report::info($sformatf("%0d jobs in %0d rounds", idx.size(), round));
  endtask
endclass
