// wrdma_test_bp: back-pressure on every side: AWREADY 25 %, WREADY 30 %, BVALID offered 50 %,
// stalls of both readies up to 60 cycles, B latency 0 .. 300 in any order; vectors and status
// requests offered with gaps (40 % and 50 % per cycle). Results as in the random test.
class wrdma_test_bp extends wrdma_test_base;
  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.n_jobs = 80;
    cfg.v_max = 100;
    cfg.adjacent_pct = 20;
    cfg.max_active = 6;
    cfg.awready_pct = 25;
    cfg.wready_pct = 30;
    cfg.bvalid_pct = 50;
    cfg.stall_pm = 20;
    cfg.stall_max = 60;
    cfg.b_lat_min = 0;
    cfg.b_lat_max = 300;
    cfg.valid_pct = 40;
    cfg.st_valid_pct = 50;
    cfg.tile_gap_max = 6;
    cfg.abort_pct = 10;
  endfunction

  virtual function void check_cover();
    need(env.mon.n_aw_stall > 200 && env.mon.n_w_stall > 200, "AW and W refused for 200 cycles");
    need(env.vdrv.n_stall > 200, "vectors refused by the unit for 200 cycles");
    need(env.mon.max_outst == AXI_WR_IDS, "all eight write IDs outstanding at once");
  endfunction
endclass
