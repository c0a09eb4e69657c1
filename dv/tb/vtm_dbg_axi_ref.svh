// vtm_dbg_axi_ref: the testbench's own counts of the AXI events that the global performance
// counters 0 - 9 count (register chapter, "Performance counters"), made from the handshakes at
// the block's AXI port while 'on' is 1. A test switches it on and off while the bus is quiet
// (no burst outstanding, no valid), so that the counts are exact whatever the delay of the
// counters' own RUN; only the cycle count then depends on that delay. It also keeps every read
// burst taken (address, length, cycle), for the single-step checks.
class vtm_dbg_axi_ref;
  virtual vtm_axi_if vif;
  vtm_tb_cfg cfg;
  bit on;
  longint unsigned cnt[10];
  int unsigned rd_out;  // read bursts outstanding: AR taken, RLAST not yet taken
  int unsigned wr_out;  // write bursts outstanding: AW taken, B not yet taken
  vtm_addr_t ar_addr[$];
  int unsigned ar_len[$];
  longint unsigned ar_cycle[$];

  function new(virtual vtm_axi_if vif_i, vtm_tb_cfg cfg_i);
    vif = vif_i;
    cfg = cfg_i;
  endfunction

  function void clear();
    foreach (cnt[i]) cnt[i] = 0;
  endfunction

  task run();
    forever begin
      @(vif.mon_cb);
      if (!vif.mon_cb.rst_ni) begin
        rd_out = 0;
        wr_out = 0;
        continue;
      end
      if (on) begin
        cnt[CNT_CYCLES]++;
        if (vif.mon_cb.rvalid && vif.mon_cb.rready) cnt[CNT_RD_BEATS]++;
        if (vif.mon_cb.wvalid && vif.mon_cb.wready) cnt[CNT_WR_BEATS]++;
        if (rd_out > 0 || vif.mon_cb.arvalid) cnt[CNT_RD_BUSY]++;
        if (rd_out >= AXI_RD_IDS) cnt[CNT_RD_NO_ID]++;
        if (vif.mon_cb.arvalid && !vif.mon_cb.arready) cnt[CNT_RD_AR_STALL]++;
        if (wr_out > 0 || vif.mon_cb.awvalid || vif.mon_cb.wvalid) cnt[CNT_WR_BUSY]++;
        if (wr_out >= AXI_WR_IDS) cnt[CNT_WR_NO_ID]++;
        if (vif.mon_cb.awvalid && !vif.mon_cb.awready) cnt[CNT_WR_AW_STALL]++;
        if (vif.mon_cb.wvalid && !vif.mon_cb.wready) cnt[CNT_WR_W_STALL]++;
      end
      if (vif.mon_cb.arvalid && vif.mon_cb.arready) begin
        rd_out++;
        ar_addr.push_back(vif.mon_cb.araddr);
        ar_len.push_back(int'(vif.mon_cb.arlen));
        ar_cycle.push_back(vif.mon_cb.cycle_i);
      end
      if (vif.mon_cb.rvalid && vif.mon_cb.rready && vif.mon_cb.rlast && rd_out > 0) rd_out--;
      if (vif.mon_cb.awvalid && vif.mon_cb.awready) wr_out++;
      if (vif.mon_cb.bvalid && vif.mon_cb.bready && wr_out > 0) wr_out--;
    end
  endtask

  // Nothing outstanding and no valid at the port in the last sampled cycle.
  function bit quiet();
    return rd_out == 0 && wr_out == 0 && !vif.mon_cb.arvalid && !vif.mon_cb.awvalid &&
        !vif.mon_cb.wvalid;
  endfunction

  // Highest byte address + 1 read by any burst taken so far within [lo, hi), or lo if none.
  function vtm_addr_t read_end_within(vtm_addr_t lo, vtm_addr_t hi);
    vtm_addr_t bb;
    vtm_addr_t a0;
    vtm_addr_t a1;
    vtm_addr_t e;
    bb = vtm_addr_t'(cfg.beat_bytes());
    e  = lo;
    foreach (ar_addr[i]) begin
      a0 = ar_addr[i] & ~(bb - 1);
      a1 = a0 + vtm_addr_t'(ar_len[i] + 1) * bb;
      if (a1 <= lo || a0 >= hi) continue;
      if (a1 > hi) a1 = hi;
      if (a1 > e) e = a1;
    end
    return e;
  endfunction
endclass
