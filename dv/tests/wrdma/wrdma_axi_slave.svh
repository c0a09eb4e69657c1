// wrdma_axi_slave: AXI4 write subordinate with a byte memory (wrdma_mem), written for this unit
// testbench (the unit has no read channels, and its checks need every strobed byte, also those
// of bursts answered with an error).
// - AWREADY and WREADY are high with their probability each cycle, and both low during stalls
//   (started at random, stall_pm per 1000 cycles, 1 .. stall_max cycles).
// - W beats are paired with accepted AWs in AW order; a beat that arrives before any AW waits
//   for one (the monitor reports that as a protocol error). Every strobed byte is written to the
//   memory when its beat is accepted, whatever the response.
// - A burst becomes answerable b_lat_min .. b_lat_max cycles after its last W beat (and its AW);
//   with b_reorder any answerable burst may go next, else the oldest. BVALID is offered with
//   bvalid_pct and held until BREADY.
// - Responses: err_pct percent of bursts get SLVERR or DECERR (even split), the rest OKAY.
class wrdma_axi_slave;
  virtual tb_wrdma_if vif;
  wrdma_cfg cfg;
  wrdma_mem mem;
  vtm_rng rng_aw;
  vtm_rng rng_w;
  vtm_rng rng_b;
  vtm_rng rng_s;

  typedef struct {
    int unsigned id;
    bit [AXI_AW-1:0] addr;
    int unsigned len;
    int unsigned beat;
    bit w_done;
    longint unsigned t_ready;
    bit [1:0] resp;
  } wr_t;

  wr_t aw_q[$];  // accepted, W not complete, AW order
  wr_t b_q[$];  // W complete, waiting for B
  bit [127:0] early_data[$];  // W beats before any AW
  bit [15:0] early_strb[$];
  bit early_last[$];
  bit awready_d;
  bit wready_d;
  bit bvalid_d;
  wr_t b_cur;
  int unsigned stall_left;
  int unsigned n_slverr;
  int unsigned n_decerr;
  int unsigned n_bursts;

  function new(virtual tb_wrdma_if vif_i, wrdma_cfg cfg_i, wrdma_mem mem_i);
    vif = vif_i;
    cfg = cfg_i;
    mem = mem_i;
    rng_aw = new(64'(cfg.seed) * 64'd31 + 64'd1);
    rng_w = new(64'(cfg.seed) * 64'd31 + 64'd2);
    rng_b = new(64'(cfg.seed) * 64'd31 + 64'd3);
    rng_s = new(64'(cfg.seed) * 64'd31 + 64'd4);
  endfunction

  function void drive_idle();
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
    awready_d = 1'b0;
    wready_d = 1'b0;
    bvalid_d = 1'b0;
  endfunction

  function void drive(longint unsigned now);
    int cand[$];
    int k;
    if (stall_left > 0) stall_left--;
    else if (cfg.stall_max > 0 && rng_s.range(0, 999) < cfg.stall_pm)
      stall_left = rng_s.range(1, cfg.stall_max);
    awready_d = (stall_left == 0) && rng_aw.pct(cfg.awready_pct);
    wready_d = (stall_left == 0) && rng_w.pct(cfg.wready_pct);
    vif.awready = awready_d;
    vif.wready = wready_d;
    if (!bvalid_d) begin
      foreach (b_q[i]) if (b_q[i].t_ready <= now) cand.push_back(i);
      if (cand.size() > 0 && rng_b.pct(cfg.bvalid_pct)) begin
        k = cfg.b_reorder ? cand[rng_b.range(0, cand.size()-1)] : cand[0];
        b_cur = b_q[k];
        b_q.delete(k);
        bvalid_d  = 1'b1;
        vif.bid   = AXI_WID_W'(b_cur.id);
        vif.bresp = b_cur.resp;
      end else begin
        // BID and BRESP hold random values while BVALID is low.
        vif.bid   = AXI_WID_W'(rng_b.range(0, AXI_WR_IDS - 1));
        vif.bresp = 2'(rng_b.range(0, 3));
      end
    end
    vif.bvalid = bvalid_d;
  endfunction

  function bit [1:0] pick_resp();
    if (!rng_b.pct(cfg.err_pct)) return AXI_RESP_OKAY;
    if (rng_b.pct(50)) begin
      n_slverr++;
      return AXI_RESP_SLVERR;
    end
    n_decerr++;
    return AXI_RESP_DECERR;
  endfunction

  function void w_beat(bit [127:0] d, bit [15:0] s, bit last, longint unsigned now);
    bit [AXI_AW-1:0] a;
    a = aw_q[0].addr + AXI_AW'(aw_q[0].beat * cfg.beat_bytes);
    for (int unsigned j = 0; j < cfg.beat_bytes; j++) begin
      if (s[j]) mem.write(a + AXI_AW'(j), d[8*j+:8]);
    end
    aw_q[0].beat++;
    // The burst ends at WLAST or at its AWLEN, whichever comes first (the monitor checks that
    // they agree).
    if (last || aw_q[0].beat > aw_q[0].len) begin
      aw_q[0].t_ready = now + rng_b.range(cfg.b_lat_min, cfg.b_lat_max);
      aw_q[0].resp = pick_resp();
      b_q.push_back(aw_q[0]);
      void'(aw_q.pop_front());
    end
  endfunction

  function void sample (longint unsigned now);
    wr_t w;
    if (awready_d && vif.awvalid === 1'b1) begin
      w.id = vif.awid;
      w.addr = vif.awaddr & ~AXI_AW'(cfg.beat_bytes - 1);
      w.len = vif.awlen;
      w.beat = 0;
      w.w_done = 1'b0;
      aw_q.push_back(w);
      n_bursts++;
      while (early_data.size() > 0 && aw_q.size() > 0) begin
        w_beat(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front(), now);
      end
    end
    if (wready_d && vif.wvalid === 1'b1) begin
      if (aw_q.size() > 0) begin
        w_beat(vif.wdata, vif.wstrb, vif.wlast, now);
      end else begin
        early_data.push_back(vif.wdata);
        early_strb.push_back(vif.wstrb);
        early_last.push_back(vif.wlast);
      end
    end
    if (bvalid_d && vif.bready === 1'b1) bvalid_d = 1'b0;
  endfunction

  function bit idle();
    return aw_q.size() == 0 && b_q.size() == 0 && !bvalid_d && early_data.size() == 0;
  endfunction

  function int unsigned outstanding();
    return aw_q.size() + b_q.size() + (bvalid_d ? 1 : 0);
  endfunction
endclass
