// top_hy_offsets: every pair of H and y start offsets within a bus beat (read DMA, unaligned
// element streams; memory-format chapter, 4-byte aligned H and y), each of them also aligned
// while the other is not, which random placement (both aligned, or both unaligned) never
// gives. One job per pair (H at h x 4 bytes, y at y x 4 bytes into a beat, h and y from 0 to
// AXI_DW/32 - 1: 16 pairs on the macro cell, 4 on the test chip), the LLR area at every byte
// offset in turn, H and y stride modes in turn, one job in three across a 4 KB boundary,
// random sizes, on two rings; every job is compared with the model (LLRs, status words, ring
// registers). Fixed seed.
class top_hy_offsets extends vtm_test_base;
  function new(vtm_env env_i);
    super.new("top_hy_offsets", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  virtual task body();
    vtm_job jobs[2][$];
    vtm_job j;
    vtm_rng rng;
    int unsigned nw;
    int unsigned bb;
    int unsigned n;
    int unsigned nr_rings;
    rng = new(64'(cfg.seed) * 64'd389 + 64'd3);
    bb = cfg.beat_bytes();
    nw = bb / 4;
    nr_rings = (cfg.num_rings > 1) ? 2 : 1;
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(nr_rings); r++) new_ring(r, 8);
    n = 0;
    for (int unsigned h = 0; h < nw; h++) begin
      for (int unsigned y = 0; y < nw; y++) begin
        j = env.seq.new_job();
        j.want_y_mode = int'(n % 4);
        j.want_h_mode = int'((n / 2) % 3);
        j.count_min_c = 4;
        j.count_max_c = 40;
        env.seq.rand_job(j);
        env.seq.place_at(j, 4 * h, 4 * y, (n * 5) % bb, n % 3 == 2);
        vtm_tb_report::info($sformatf("H offset %0d, y offset %0d: %s", 4 * h, 4 * y, j.sprint()));
        jobs[n%nr_rings].push_back(j);
        n++;
      end
    end
    min_jobs = n;
    // Four jobs per ring and round.
    while (jobs[0].size() > 0 || (nr_rings > 1 && jobs[1].size() > 0)) begin
      for (int r = 0; r < int'(nr_rings); r++) begin
        vtm_job q[$];
        while (q.size() < 4 && jobs[r].size() > 0) q.push_back(jobs[r].pop_front());
        if (q.size() > 0) env.seq.submit(r, q);
      end
      finish_rings(RINGS_LIMIT'((1 << nr_rings) - 1), rng.pct(50));
    end
  endtask
endclass
