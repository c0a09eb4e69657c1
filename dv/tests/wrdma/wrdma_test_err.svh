// wrdma_test_err: error responses: 8 % of the bursts (LLR and status) answered SLVERR or DECERR.
// A failing LLR burst must retire with err and its AWADDR (and its vector count), a failing
// status write must be acknowledged with err; the job-manager model kills the job on its first
// write error (its later vectors are then killed), and writes ST_WR_ERR back.
class wrdma_test_err extends wrdma_test_base;
  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.n_jobs = 160;
    cfg.v_min = 4;
    cfg.v_max = 100;
    cfg.adjacent_pct = 20;
    cfg.max_active = 6;
    cfg.status_pct = 70;
    cfg.err_pct = 8;
    cfg.extra_status_pm = 15;
  endfunction

  virtual function void check_cover();
    need(env.slave.n_slverr > 0 && env.slave.n_decerr > 0, "SLVERR and DECERR responses");
    need(env.sb.n_ret_err >= 5, "five or more retires with err");
    need(env.sb.n_ack_err > 0, "a status acknowledge with err");
    need(env.jm.n_wr_err_jobs >= 5 && env.jm.n_killed > 0, "jobs killed after a write error");
  endfunction
endclass
