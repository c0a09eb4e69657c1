// wrdma_test_kill: kills (160 jobs): half of the jobs aborted after a random vector (kill-mask
// bit set 0 .. 20 cycles later, then up to two tiles with tag.killed, then the stream stops
// without job_last), and 3 % of tiles with a read error (tag.killed, and the job is killed).
// Vectors killed by tag or by a mask bit set before their handshake must not be written and
// retire as one-vector reports; live ones are written and retired by their bursts; the open
// bursts of a stopped stream must still be written and retired (idle close). 30 % of the LLR
// areas follow the previous job's area directly.
class wrdma_test_kill extends wrdma_test_base;
  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.n_jobs = 160;
    cfg.v_min = 8;
    cfg.v_max = 100;
    cfg.adjacent_pct = 30;
    cfg.max_active = 6;
    cfg.abort_pct = 50;
    cfg.rd_err_pct = 3;
  endfunction

  virtual function void check_cover();
    need(env.jm.n_aborted >= 10, "ten or more aborted jobs");
    need(env.jm.n_rd_err_jobs > 0, "a job with a read-error tile");
    need(env.sb.n_killed_tag > 0, "vectors killed by tag");
    need(env.sb.n_killed_mask > 0, "vectors killed by the kill mask only");
    need(env.sb.n_ret_kill > 0, "killed-vector retires");
  endfunction
endclass
