// wrdma_test_axi: AXI4 write rules under stress: most LLR bases just below a 4 KB page end,
// long random B latency (40 .. 200 cycles, any order) so that every write ID is in use, little
// back-pressure; tiles mostly from the job of the previous tile, so that bursts fill up. The
// monitor's rules (4 KB, WSTRB, WLAST, AW before W, IDs, outstanding limit) apply in every
// test; this one requires that each case occurred.
class wrdma_test_axi extends wrdma_test_base;
  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.n_jobs = 100;
    cfg.v_min = 20;
    cfg.v_max = 160;
    cfg.max_active = 4;
    cfg.same_job_pct = 80;
    cfg.page_end_pct = 90;
    cfg.b_lat_min = 40;
    cfg.b_lat_max = 200;
    cfg.awready_pct = 90;
    cfg.wready_pct = 90;
    cfg.valid_pct = 95;
    cfg.tile_gap_max = 1;
  endfunction

  virtual function void check_cover();
    need(env.mon.n_page_end >= 20, "20 or more bursts ended at a 4 KB boundary");
    need(env.mon.max_outst == AXI_WR_IDS, "all eight write IDs outstanding at once");
    need(env.mon.n_full > 0, "16-beat bursts");
    need(env.mon.n_first_partial > 0 && env.mon.n_last_partial > 0,
         "bursts with a partial first and a partial last beat");
  endfunction
endclass
