// wrdma_test_stream: dense packing and the close of a job's last burst (unit page, contract and
// packer). One job of 700 contiguous 24-byte vectors (4 x 4 64-QAM) offered every cycle,
// memory without back-pressure (B latency 20 .. 40): its bursts must follow each other without
// a gap or overlap, and every burst but the last must be 16 beats long or end at a 4 KB page
// end. Then six single-vector jobs, 150 cycles apart: each burst's AWVALID must rise fewer
// than IDLE_CLOSE (16) cycles after the vector's handshake (the job's last vector closes its
// burst at once); the measured cycles are printed.
class wrdma_test_stream extends wrdma_test_base;
  wrdma_job big;
  wrdma_job singles[$];

  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.max_active = 1;
    cfg.valid_pct = 100;
    cfg.tile_gap_max = 0;
    cfg.long_gap_pct = 0;
    cfg.awready_pct = 100;
    cfg.wready_pct = 100;
    cfg.bvalid_pct = 100;
    cfg.b_lat_min = 20;
    cfg.b_lat_max = 40;
    cfg.job_gap = 150;
    cfg.page_end_pct = 0;
  endfunction

  virtual function void make_jobs();
    big = env.jm.add_job(4, 6, 700, 1'b0, -1);
    for (int i = 0; i < 6; i++) begin
      singles.push_back(env.jm.add_job(rng.range(1, 4), 2 * rng.range(1, 4), 1, 1'b0, -1));
    end
  endfunction

  virtual function void check_cover();
    wrdma_burst l[$];
    bit [AXI_AW-1:0] lo;
    bit [AXI_AW-1:0] hi;
    int unsigned bb;
    bb = cfg.beat_bytes;
    lo = big.base & ~AXI_AW'(bb - 1);
    hi = (big.base + AXI_AW'(big.nvec * big.nbytes) + AXI_AW'(bb - 1)) & ~AXI_AW'(bb - 1);
    foreach (env.sb.bursts[i]) begin
      if (env.sb.bursts[i].addr >= lo && env.sb.bursts[i].addr < hi) l.push_back(env.sb.bursts[i]);
    end
    need(l.size() > 0, "bursts of the long job");
    if (l.size() == 0) return;
    vtm_tb_report::check(l[0].addr == lo, $sformatf(
                         "stream starts at 0x%010h, expected 0x%010h", l[0].addr, lo));
    vtm_tb_report::check(l[$].end_addr(bb) == hi, $sformatf(
                         "stream ends at 0x%010h, expected 0x%010h", l[$].end_addr(bb), hi));
    for (int i = 0; i < l.size(); i++) begin
      if (i + 1 < l.size()) begin
        vtm_tb_report::check(l[i+1].addr == l[i].end_addr(bb), $sformatf(
                             "stream: %s follows %s: gap or overlap", l[i+1].sprint(), l[i].sprint()
                             ));
        vtm_tb_report::check(l[i].len == AXI_BURST_MAX - 1 || l[i].end_addr(bb) [11:0] == 0,
                             $sformatf(
                             "stream: %s neither 16 beats nor at a 4 KB page end", l[i].sprint()));
      end
    end
    foreach (singles[k]) begin
      wrdma_vec   v;
      wrdma_burst b;
      v = null;
      b = null;
      foreach (env.sb.vecs[i]) if (env.sb.vecs[i].job == singles[k]) v = env.sb.vecs[i];
      if (v != null && v.bursts.size() > 0) b = v.bursts[0];
      vtm_tb_report::check(b != null, $sformatf("%s not written", singles[k].sprint()));
      if (b == null) continue;
      $display("  single-vector job %0d (%0d bytes): handshake to AWVALID %0d, to retire %0d", k,
               v.nbytes, b.t_awv - v.t_acc, b.t_ret - v.t_acc);
      vtm_tb_report::check(b.t_awv - v.t_acc < 16, $sformatf(
                           "%s: AWVALID %0d cycles after the handshake: not before the idle close",
                           singles[k].sprint(),
                           b.t_awv - v.t_acc
                           ));
    end
  endfunction
endclass
