// top_unaligned: H and y at 4-byte offsets that are not aligned to the bus width, LLR areas at
// any byte offset, strides that are not multiples of the beat (gaps, overlapping vectors, zero
// strides, one H for all groups), and H, y and LLR regions placed across 4 KB boundaries, with a
// ring above 4 GB. Long jobs make LLR bursts of 16 beats and LLR areas that cross 4 KB.
class top_unaligned extends vtm_test_base;
  function new(vtm_env env_i);
    super.new("top_unaligned", env_i);
    min_jobs = 40;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    vtm_rng rng;
    int unsigned nr_rings;
    rng = new(64'(cfg.seed) * 64'd131 + 64'd5);
    nr_rings = (cfg.num_rings > 2) ? 2 : cfg.num_rings;
    env.alloc.next_ring = 40'h05_0000_0040;
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(nr_rings); r++) new_ring(r, 8);
    for (int round = 0; round < 8; round++) begin
      for (int r = 0; r < int'(nr_rings); r++) begin
        jobs.delete();
        for (int n = 0; n < 3; n++) begin
          j = env.seq.new_job();
          j.want_y_mode = (round + n) % 4;
          j.want_h_mode = (round + r + n) % 3;
          j.count_max_c = (n == 0 && round % 2 == 0) ? 200 : 20;
          j.count_min_c = (n == 0 && round % 2 == 0) ? 120 : 1;
          env.seq.rand_job(j);
          env.seq.place(j, 1'b1, (round + n) % 2 == 1);
          jobs.push_back(j);
        end
        env.seq.submit(r, jobs);
      end
      finish_rings((1 << nr_rings) - 1, round % 2 == 0);
    end
  endtask
endclass
