// wrdma_test_random: 160 random jobs (every NT x m byte count, 1 .. 120 vectors, LLR bases at any
// byte, a quarter of them just below a 4 KB page end, 30 % right after the previous job's area,
// which may still be written by another context), up to six interleaved, random gaps (some
// above the idle close), status write-back on half of them, moderate AXI back-pressure and B
// latency 1 .. 40 in any order. Memory compared byte for byte.
class wrdma_test_random extends wrdma_test_base;
  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.n_jobs = 160;
    cfg.v_max = 120;
    cfg.adjacent_pct = 30;
    cfg.max_active = 6;
  endfunction

  virtual function void check_cover();
    need(env.sb.n_written >= 5000, "at least 5,000 vectors written");
    need(env.jm.n_ctx_used >= 8, "eight or more contexts used");
    need(env.mon.n_first_partial > 0 && env.mon.n_last_partial > 0,
         "bursts with a partial first and a partial last beat");
    need(env.mon.n_page_end > 0, "a burst ended at a 4 KB boundary");
    need(env.sb.n_cont_resume > 0, "a burst continuing in the last beat of the previous one");
    need(env.sb.n_acks > 0, "status writes");
    need(env.jm.n_adjacent >= 5, "five or more jobs placed right after the previous one");
  endfunction
endclass
