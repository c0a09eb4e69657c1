// vtm_axi_slave: AXI4 memory subordinate in front of vtm_axi_mem.
// - Latency: the first R beat of a burst at least rd_latency (+ 0 .. rd_jitter) cycles after its
//   AR, the B response at least wr_latency (+ 0 .. wr_jitter) cycles after the last W beat.
// - Order: with rd_reorder / wr_reorder, any burst whose latency has passed may answer next
//   (bursts of one ID always in order); with rd_interleave, R beats of different IDs interleave
//   beat by beat.
// - Back-pressure: ARREADY, AWREADY and WREADY are high with their probability each cycle;
//   RVALID and BVALID are offered with theirs.
// - Errors: a read beat answers the response of an error window it touches; a write burst answers
//   the response of a window that holds one of its written bytes, and is then not committed.
// - Writes are committed to the memory when their B response is taken.
// - Reset (rst_ni low) drops every burst in flight and drives every valid and ready low.
class vtm_axi_slave;
  virtual vtm_axi_if vif;
  vtm_tb_cfg cfg;
  vtm_axi_mem mem;
  vtm_rng rng_ar;
  vtm_rng rng_r;
  vtm_rng rng_aw;
  vtm_rng rng_w;
  vtm_rng rng_b;

  vtm_axi_burst rd_q[$];  // accepted reads, AR order
  vtm_axi_burst aw_q[$];  // accepted AWs waiting for their W beats
  bit [127:0] wq_data[$];  // W beats not yet matched to an AW
  bit [15:0] wq_strb[$];
  bit wq_last[$];
  vtm_axi_burst b_q[$];  // complete writes waiting for B, completion order
  longint unsigned seq_rd;
  longint unsigned seq_wr;

  // Statistics
  longint unsigned r_beats;
  longint unsigned w_beats;
  longint unsigned rd_bursts;
  longint unsigned wr_bursts;

  function new(virtual vtm_axi_if vif_i, vtm_tb_cfg cfg_i, vtm_axi_mem mem_i);
    vif = vif_i;
    cfg = cfg_i;
    mem = mem_i;
    rng_ar = new(64'(cfg.seed) * 64'd11 + 64'd1);
    rng_r = new(64'(cfg.seed) * 64'd11 + 64'd2);
    rng_aw = new(64'(cfg.seed) * 64'd11 + 64'd3);
    rng_w = new(64'(cfg.seed) * 64'd11 + 64'd4);
    rng_b = new(64'(cfg.seed) * 64'd11 + 64'd5);
  endfunction

  function vtm_addr_t beat_addr(vtm_axi_burst b, int unsigned i);
    vtm_addr_t bb;
    bb = vtm_addr_t'(cfg.beat_bytes());
    return (b.addr & ~(bb - 1)) + vtm_addr_t'(i) * bb;
  endfunction

  task run();
    vif.cb.arready <= 1'b0;
    vif.cb.awready <= 1'b0;
    vif.cb.wready <= 1'b0;
    vif.cb.rvalid <= 1'b0;
    vif.cb.bvalid <= 1'b0;
    vif.cb.rid <= '0;
    vif.cb.rdata <= '0;
    vif.cb.rresp <= '0;
    vif.cb.rlast <= 1'b0;
    vif.cb.bid <= '0;
    vif.cb.bresp <= '0;
    fork
      ar_loop();
      r_loop();
      aw_loop();
      w_loop();
      b_loop();
    join_none
  endtask

  task ar_loop();
    bit rdy;
    vtm_axi_burst b;
    rdy = 1'b0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_ni) begin
        rd_q.delete();
        rdy = 1'b0;
        vif.cb.arready <= 1'b0;
        continue;
      end
      if (rdy && vif.cb.arvalid) begin
        b = new();
        b.is_write = 1'b0;
        b.id = vif.cb.arid;
        b.addr = vif.cb.araddr;
        b.len = vif.cb.arlen;
        b.t_addr = vif.cb.cycle_i;
        b.t_ready = vif.cb.cycle_i + cfg.rd_latency + rng_ar.range(0, cfg.rd_jitter);
        b.seq = seq_rd++;
        rd_q.push_back(b);
        rd_bursts++;
      end
      rdy = rng_ar.pct(cfg.arready_pct);
      vif.cb.arready <= rdy;
    end
  endtask

  // Index in rd_q of the next burst to answer, or -1.
  function int pick_read(longint unsigned now);
    int cand[$];
    bit [AXI_RD_IDS-1:0] seen;
    seen = '0;
    foreach (rd_q[i]) begin
      if (seen[rd_q[i].id]) continue;
      seen[rd_q[i].id] = 1'b1;
      if (rd_q[i].t_ready <= now) begin
        cand.push_back(i);
        if (!cfg.rd_reorder) break;
      end else if (!cfg.rd_reorder) begin
        break;
      end
    end
    if (cand.size() == 0) return -1;
    return cand[rng_r.range(0, cand.size()-1)];
  endfunction

  task r_loop();
    vtm_axi_burst cur;
    bit drv;
    int idx;
    bit [127:0] data;
    vtm_addr_t a;
    cur = null;
    drv = 1'b0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_ni) begin
        cur = null;
        drv = 1'b0;
        vif.cb.rvalid <= 1'b0;
        vif.cb.rlast  <= 1'b0;
        continue;
      end
      if (drv && vif.cb.rready) begin
        r_beats++;
        cur.beat++;
        drv = 1'b0;
        if (cur.beat > cur.len) begin
          foreach (rd_q[i]) begin
            if (rd_q[i] == cur) begin
              rd_q.delete(i);
              break;
            end
          end
          cur = null;
        end
      end
      if (drv) continue;
      idx = -1;
      if (cur != null && !cfg.rd_interleave) begin
        foreach (rd_q[i]) if (rd_q[i] == cur) idx = i;
      end else begin
        idx = pick_read(vif.cb.cycle_i);
      end
      if (idx >= 0 && rng_r.pct(cfg.rvalid_pct)) begin
        cur = rd_q[idx];
        a = beat_addr(cur, cur.beat);
        data = '0;
        for (int unsigned b = 0; b < cfg.beat_bytes(); b++) data[8*b+:8] = mem.read8(a + b);
        if (!mem.beat_has_init(a, cfg.beat_bytes())) begin
          mem.uninit_beats++;
          vtm_tb_report::error(
              $sformatf(
              "AXI memory: read beat 0x%010h holds no initialised byte (%s)", a, cur.sprint()));
        end
        vif.cb.rid <= AXI_RID_W'(cur.id);
        vif.cb.rdata <= data;
        vif.cb.rresp <= mem.read_resp(a, cfg.beat_bytes());
        vif.cb.rlast <= (cur.beat == cur.len);
        vif.cb.rvalid <= 1'b1;
        drv = 1'b1;
      end else begin
        vif.cb.rvalid <= 1'b0;
      end
    end
  endtask

  task aw_loop();
    bit rdy;
    vtm_axi_burst b;
    rdy = 1'b0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_ni) begin
        aw_q.delete();
        rdy = 1'b0;
        vif.cb.awready <= 1'b0;
        continue;
      end
      if (rdy && vif.cb.awvalid) begin
        b = new();
        b.is_write = 1'b1;
        b.id = vif.cb.awid;
        b.addr = vif.cb.awaddr;
        b.len = vif.cb.awlen;
        b.t_addr = vif.cb.cycle_i;
        b.seq = seq_wr++;
        aw_q.push_back(b);
        wr_bursts++;
        match_writes(vif.cb.cycle_i);
      end
      rdy = rng_aw.pct(cfg.awready_pct);
      vif.cb.awready <= rdy;
    end
  endtask

  // Pair complete W bursts with AWs in order and schedule their B responses.
  function void match_writes(longint unsigned now);
    int last_idx;
    vtm_axi_burst b;
    vtm_addr_t a;
    bit [1:0] r;
    forever begin
      if (aw_q.size() == 0) return;
      last_idx = -1;
      foreach (wq_last[i]) begin
        if (wq_last[i]) begin
          last_idx = i;
          break;
        end
      end
      if (last_idx < 0) return;
      b = aw_q.pop_front();
      b.resp = AXI_RESP_OKAY;
      for (int i = 0; i <= last_idx; i++) begin
        b.wdata.push_back(wq_data.pop_front());
        b.wstrb.push_back(wq_strb.pop_front());
        void'(wq_last.pop_front());
      end
      foreach (b.wdata[i]) begin
        a = beat_addr(b, i);
        for (int unsigned j = 0; j < cfg.beat_bytes(); j++) begin
          if (b.wstrb[i][j]) begin
            r = mem.write_resp(a + j);
            if (r != AXI_RESP_OKAY && b.resp == AXI_RESP_OKAY) b.resp = r;
          end
        end
      end
      b.err = b.resp[1];
      b.t_last = now;
      b.t_ready = now + cfg.wr_latency + rng_w.range(0, cfg.wr_jitter);
      b_q.push_back(b);
    end
  endfunction

  task w_loop();
    bit rdy;
    rdy = 1'b0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_ni) begin
        wq_data.delete();
        wq_strb.delete();
        wq_last.delete();
        b_q.delete();
        rdy = 1'b0;
        vif.cb.wready <= 1'b0;
        continue;
      end
      if (rdy && vif.cb.wvalid) begin
        w_beats++;
        wq_data.push_back(vif.cb.wdata);
        wq_strb.push_back(vif.cb.wstrb);
        wq_last.push_back(vif.cb.wlast);
        if (vif.cb.wlast) match_writes(vif.cb.cycle_i);
      end
      rdy = rng_w.pct(cfg.wready_pct);
      vif.cb.wready <= rdy;
    end
  endtask

  function int pick_write(longint unsigned now);
    int cand[$];
    bit [AXI_WR_IDS-1:0] seen;
    seen = '0;
    foreach (b_q[i]) begin
      if (seen[b_q[i].id]) continue;
      seen[b_q[i].id] = 1'b1;
      if (b_q[i].t_ready <= now) begin
        cand.push_back(i);
        if (!cfg.wr_reorder) break;
      end else if (!cfg.wr_reorder) begin
        break;
      end
    end
    if (cand.size() == 0) return -1;
    return cand[rng_b.range(0, cand.size()-1)];
  endfunction

  function void commit(vtm_axi_burst b);
    vtm_addr_t a;
    if (b.resp != AXI_RESP_OKAY) return;
    foreach (b.wdata[i]) begin
      a = beat_addr(b, i);
      for (int unsigned j = 0; j < cfg.beat_bytes(); j++)
      if (b.wstrb[i][j]) mem.commit8(a + j, b.wdata[i][8*j+:8]);
    end
  endfunction

  task b_loop();
    vtm_axi_burst cur;
    bit drv;
    int idx;
    cur = null;
    drv = 1'b0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_ni) begin
        cur = null;
        drv = 1'b0;
        vif.cb.bvalid <= 1'b0;
        continue;
      end
      if (drv && vif.cb.bready) begin
        commit(cur);
        foreach (b_q[i]) begin
          if (b_q[i] == cur) begin
            b_q.delete(i);
            break;
          end
        end
        cur = null;
        drv = 1'b0;
      end
      if (drv) continue;
      idx = pick_write(vif.cb.cycle_i);
      if (idx >= 0 && rng_b.pct(cfg.bvalid_pct)) begin
        cur = b_q[idx];
        vif.cb.bid <= AXI_WID_W'(cur.id);
        vif.cb.bresp <= cur.resp;
        vif.cb.bvalid <= 1'b1;
        drv = 1'b1;
      end else begin
        vif.cb.bvalid <= 1'b0;
      end
    end
  endtask

  // Nothing in flight in the memory.
  function bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && wq_data.size() == 0;
  endfunction
endclass
