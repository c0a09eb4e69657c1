// wrdma_test_base: base class of the write DMA unit tests. configure() sets the knobs,
// make_jobs() fills the job-manager model's todo list (random jobs by default), check_cover()
// requires that the run exercised what the test is for (a requirement not met fails the test).
// AXI_ATTR's AWCACHE and AWPROT are random per seed and constant during the run.
class wrdma_test_base;
  string test_name;
  virtual tb_wrdma_if vif;
  wrdma_cfg cfg;
  wrdma_env env;
  vtm_rng rng;

  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    vif = vif_i;
    cfg = new(axi_dw, seed);
    rng = new(64'(seed) * 64'd53 + 64'd7);
    cfg.awcache = 4'(rng.range(0, 15));
    cfg.awprot = 3'(rng.range(0, 7));
  endfunction

  virtual function void configure();
  endfunction

  virtual function void make_jobs();
    env.jm.gen_jobs();
  endfunction

  virtual function void check_cover();
  endfunction

  function void need(bit ok, string what);
    vtm_tb_report::check(ok, {"coverage requirement not met: ", what});
  endfunction

  function void report();
    $display("%s: %0d cycles, %0d jobs (%0d contexts), %0d vectors handed over, %0d written",
             test_name, env.t_end, env.jm.n_completed, env.jm.n_ctx_used, env.vdrv.n_acc,
             env.sb.n_written);
    $display("  bursts %0d (16 beats %0d, ended at 4 KB %0d, partial first/last beat %0d/%0d),",
             env.mon.n_aw, env.mon.n_full, env.mon.n_page_end, env.mon.n_first_partial,
             env.mon.n_last_partial);
    $display("  max outstanding %0d, W beats %0d, AW/W/input stall cycles %0d/%0d/%0d",
             env.mon.max_outst, env.mon.n_w_beats, env.mon.n_aw_stall, env.mon.n_w_stall,
             env.vdrv.n_stall);
    $display("  retires: bursts %0d (nvec 0: %0d, err %0d), killed vectors %0d",
             env.sb.n_ret_burst, env.sb.n_ret_zero, env.sb.n_ret_err, env.sb.n_ret_kill);
    $display("  acks %0d (err %0d, %0d before an older LLR retire)", env.sb.n_acks,
             env.sb.n_ack_err, env.sb.n_ack_early);
    $display("  vectors killed by tag %0d, by mask %0d, open %0d (%0d written)",
             env.sb.n_killed_tag, env.sb.n_killed_mask, env.sb.n_ambig, env.sb.n_ambig_written);
    $display("  jobs killed %0d (abort %0d, read error %0d, write error %0d), adjacent %0d",
             env.jm.n_killed, env.jm.n_aborted, env.jm.n_rd_err_jobs, env.jm.n_wr_err_jobs,
             env.jm.n_adjacent);
    $display("  SLVERR %0d, DECERR %0d, bursts resumed in the previous burst's last beat %0d",
             env.slave.n_slverr, env.slave.n_decerr, env.sb.n_cont_resume);
    $display("  checks %0d, errors %0d", vtm_tb_report::checks, vtm_tb_report::errors);
  endfunction

  task run();
    configure();
    env = new(vif, cfg);
    make_jobs();
    env.run();
    check_cover();
    report();
  endtask

  function bit passed();
    return vtm_tb_report::errors == 0 && vtm_tb_report::checks > 0;
  endfunction
endclass
