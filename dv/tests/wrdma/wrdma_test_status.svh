// wrdma_test_status: status write-back: every job writes its status word when its vectors have
// all retired, plus status writes of other rings at random times (about 3 per 100 cycles)
// between the LLR traffic; B latency 1 .. 80 in any order, so that status bursts are answered
// before older LLR bursts. Checks the form of each status write (one beat, the four bytes, the
// word little endian), its acknowledge {ring, err} in the cycle after its B, and the retire
// order of the LLR bursts around them.
class wrdma_test_status extends wrdma_test_base;
  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.n_jobs = 160;
    cfg.v_max = 30;
    cfg.adjacent_pct = 20;
    cfg.max_active = 8;
    cfg.status_pct = 100;
    cfg.extra_status_pm = 30;
    cfg.b_lat_max = 80;
  endfunction

  virtual function void check_cover();
    need(env.sb.n_acks >= 250, "250 or more status acknowledges");
    need(env.sb.n_ack_early > 0, "an acknowledge while an older LLR burst had not retired");
  endfunction
endclass
