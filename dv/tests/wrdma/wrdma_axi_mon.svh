// wrdma_axi_mon: passive monitor of the unit's AXI4 write channels and its pulses, sampled
// shortly before each rising clock edge. Checks the AXI4 rules of the DMA units (interfaces
// chapter, "AXI4 rules of the DMA units"; unit page, contract): AWSIZE full width, INCR, at most
// 16 beats, beat-aligned AWADDR, no burst across 4 KB, AWCACHE/AWPROT from AXI_ATTR, one AWID
// per outstanding burst and at most AXI_WR_IDS outstanding, W beats only after or with their
// AW and in AW order, WLAST on the last beat, no empty WSTRB, AW and W held while not ready,
// B only for a burst whose data is complete, no X on the unit's valid outputs. It assembles
// each burst (wrdma_burst) and hands every strobed byte, each WLAST, each B and each retire and
// acknowledge pulse to the scoreboard, and the retire pulses to the job-manager model.
class wrdma_axi_mon;
  virtual tb_wrdma_if vif;
  wrdma_cfg cfg;
  wrdma_scoreboard sb;
  wrdma_jm jm;

  wrdma_burst w_q[$];  // AW accepted, W not complete, AW order
  wrdma_burst outst[int unsigned];  // AW accepted, no B yet, by AWID
  int unsigned n_aw;
  bit awv_prev;
  bit aw_hold;  // AWVALID was high without AWREADY in the previous cycle
  bit [AXI_WID_W+AXI_AW+8+3+2+4+3-1:0] aw_prev;
  bit w_hold;
  bit [128+16+1-1:0] w_prev;
  longint unsigned t_awv;
  // Statistics for the tests' coverage requirements
  int unsigned max_outst;
  int unsigned n_page_end;  // bursts ending at a 4 KB boundary with fewer than 16 beats
  int unsigned n_full;  // 16-beat bursts
  int unsigned n_first_partial;
  int unsigned n_last_partial;
  longint unsigned n_aw_stall;
  longint unsigned n_w_stall;
  longint unsigned n_w_beats;
  int unsigned n_b;
  bit quiet;  // set by the environment once everything has completed

  function new(virtual tb_wrdma_if vif_i, wrdma_cfg cfg_i, wrdma_scoreboard sb_i, wrdma_jm jm_i);
    vif = vif_i;
    cfg = cfg_i;
    sb  = sb_i;
    jm  = jm_i;
  endfunction

  function void sample (longint unsigned now);
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    if ($isunknown(
            {
              vif.awvalid,
              vif.wvalid,
              vif.bready,
              vif.ret_valid,
              vif.ack_valid,
              vif.rob_ready,
              vif.st_ready
            }
        )) begin
      vtm_tb_report::error($sformatf("cycle %0d: X on a valid or ready output of the unit", now));
      return;
    end
    if (quiet && (vif.awvalid || vif.wvalid || vif.ret_valid || vif.ack_valid))
      vtm_tb_report::error($sformatf(
                           "cycle %0d: AXI or pulse activity after every item completed", now));
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
    b_fire  = vif.bvalid && vif.bready;
    if (vif.awvalid && !awv_prev) t_awv = now;
    if (vif.awvalid && !vif.awready) n_aw_stall++;
    if (vif.wvalid && !vif.wready) n_w_stall++;
    // AW and W held while not ready.
    if (aw_hold) begin
      vtm_tb_report::check(
          vif.awvalid && {vif.awid, vif.awaddr, vif.awlen, vif.awsize,
          vif.awburst, vif.awcache, vif.awprot} == aw_prev,
          $sformatf("cycle %0d: AW changed or dropped before AWREADY", now));
    end
    if (w_hold) begin
      vtm_tb_report::check(vif.wvalid && {vif.wdata, vif.wstrb, vif.wlast} == w_prev, $sformatf(
                           "cycle %0d: W changed or dropped before WREADY", now));
    end
    aw_hold = vif.awvalid && !vif.awready;
    aw_prev = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot};
    w_hold  = vif.wvalid && !vif.wready;
    w_prev  = {vif.wdata, vif.wstrb, vif.wlast};
    if (aw_fire) do_aw(now);
    if (w_fire) do_w(now);
    if (b_fire) do_b(now);
    awv_prev = vif.awvalid && !aw_fire;
    if (vif.ret_valid) begin
      sb.on_retire(vif.ret, now);
      jm.on_retire(vif.ret, now);
    end
    if (vif.ack_valid) sb.on_ack(vif.ack, now);
  endfunction

  function void do_aw(longint unsigned now);
    wrdma_burst  b;
    int unsigned bb;
    bb = cfg.beat_bytes;
    b = new();
    b.n = n_aw++;
    b.id = vif.awid;
    b.addr = vif.awaddr;
    b.len = vif.awlen;
    b.cache = vif.awcache;
    b.prot = vif.awprot;
    b.t_awv = t_awv;
    b.t_aw = now;
    vtm_tb_report::check(vif.awsize == 3'($clog2(bb)), $sformatf(
                         "cycle %0d: AWSIZE %0d, full-width beats need %0d (%s)",
                         now,
                         vif.awsize,
                         $clog2(
                             bb
                         ),
                         b.sprint()
                         ));
    vtm_tb_report::check(vif.awburst == AXI_BURST_INCR, $sformatf(
                         "cycle %0d: AWBURST %0d is not INCR (%s)", now, vif.awburst, b.sprint()));
    vtm_tb_report::check(vif.awlen < AXI_BURST_MAX, $sformatf(
                         "cycle %0d: AWLEN %0d above 15 (%s)", now, vif.awlen, b.sprint()));
    vtm_tb_report::check((vif.awaddr & AXI_AW'(bb - 1)) == 0, $sformatf(
                         "cycle %0d: AWADDR not beat aligned (%s)", now, b.sprint()));
    vtm_tb_report::check(int'(vif.awaddr[11:0]) + (int'(vif.awlen) + 1) * int'(bb) <= 4096,
                         $sformatf("cycle %0d: burst crosses a 4 KB boundary (%s)", now, b.sprint()
                         ));
    vtm_tb_report::check(vif.awcache == cfg.awcache && vif.awprot == cfg.awprot, $sformatf(
                         "cycle %0d: AWCACHE %0h AWPROT %0h, AXI_ATTR gives %0h %0h (%s)",
                         now,
                         vif.awcache,
                         vif.awprot,
                         cfg.awcache,
                         cfg.awprot,
                         b.sprint()
                         ));
    if (outst.exists(b.id)) begin
      vtm_tb_report::error(
          $sformatf(
          "cycle %0d: AWID %0d reused while %s is outstanding", now, b.id, outst[b.id].sprint()));
    end
    outst[b.id] = b;
    if (outst.num() > max_outst) max_outst = outst.num();
    vtm_tb_report::check(
        outst.num() <= AXI_WR_IDS, $sformatf(
        "cycle %0d: %0d write bursts outstanding, at most %0d", now, outst.num(), AXI_WR_IDS));
    if (int'(b.end_addr(bb) & 40'hFFF) == 0 && b.len < AXI_BURST_MAX - 1) n_page_end++;
    if (b.len == AXI_BURST_MAX - 1) n_full++;
    w_q.push_back(b);
    sb.on_aw(b, now);
  endfunction

  function void do_w(longint unsigned now);
    wrdma_burst b;
    bit [AXI_AW-1:0] a;
    bit [15:0] full;
    int unsigned bb;
    bb   = cfg.beat_bytes;
    full = 16'((32'd1 << bb) - 1);
    n_w_beats++;
    if (w_q.size() == 0) begin
      vtm_tb_report::error($sformatf("cycle %0d: W beat with no accepted AW waiting", now));
      return;
    end
    b = w_q[0];
    vtm_tb_report::check(
        vif.wlast == (b.beats == b.len), $sformatf(
        "cycle %0d: WLAST %0b on beat %0d of %s", now, vif.wlast, b.beats, b.sprint()));
    vtm_tb_report::check((vif.wstrb & full) != 0, $sformatf(
                         "cycle %0d: beat %0d of %s has no byte strobe", now, b.beats, b.sprint()));
    vtm_tb_report::check((vif.wstrb & ~full) == 0, $sformatf(
                         "cycle %0d: WSTRB 0x%0h beyond the bus width", now, vif.wstrb));
    if (b.beats == 0 && (vif.wstrb & full) != full) n_first_partial++;
    if (b.beats == b.len && (vif.wstrb & full) != full) n_last_partial++;
    a = b.addr + AXI_AW'(b.beats * bb);
    for (int unsigned j = 0; j < bb; j++) begin
      if (vif.wstrb[j]) sb.on_byte(b, a + AXI_AW'(j), vif.wdata[8*j+:8], now);
    end
    b.beats++;
    if (vif.wlast || b.beats > b.len) begin
      b.w_done  = 1'b1;
      b.t_wlast = now;
      void'(w_q.pop_front());
      sb.on_wlast(b, now);
    end
  endfunction

  function void do_b(longint unsigned now);
    wrdma_burst b;
    n_b++;
    if (!outst.exists(vif.bid)) begin
      vtm_tb_report::error($sformatf("cycle %0d: B for AWID %0d, no burst outstanding", now, vif.bid
                           ));
      return;
    end
    b = outst[vif.bid];
    outst.delete(vif.bid);
    if (!b.w_done) begin
      vtm_tb_report::error(
          $sformatf("cycle %0d: memory answered %s before its last W beat", now, b.sprint()));
    end
    b.b_done = 1'b1;
    b.t_b = now;
    b.resp = vif.bresp;
    b.err = vif.bresp[1];
    sb.on_b(b, now);
  endfunction
endclass
