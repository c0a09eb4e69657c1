// rddma_slave: AXI4 read subordinate in front of rddma_mem (AR and R channels only).
// Function:
//   - ARREADY is high with the phase's probability each cycle; an AR is taken when ARVALID and
//     ARREADY are both high.
//   - A burst may answer from lat_min .. lat_max cycles (drawn per burst) after its AR.
//   - With reorder, any burst whose latency has passed may answer next (beats of one burst, and
//     so of one ID, always in address order); without it only the oldest burst.
//   - With interleave, each beat may come from a different burst (AXI4 read interleaving across
//     IDs); without it a burst's beats are sent back to back once it has started.
//   - An available beat is offered with the phase's RVALID probability; once offered, RVALID,
//     RID, RDATA, RRESP and RLAST are held until RREADY. While RVALID is low they carry random
//     values.
//   - Beat i of a burst reads the beat at ARADDR + i * AXI_DW/8 (ARADDR taken beat-aligned) and
//     answers the memory's response of that beat address; RLAST on beat ARLEN.
//   - Reset (rst_n low) drops every burst and drives ARREADY and RVALID low.
class rddma_slave;
  virtual tb_rddma_if vif;
  rddma_cfg cfg;
  rddma_mem mem;
  rddma_rng rng;

  typedef struct {
    int unsigned id;
    bit [AXI_AW-1:0] addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned t_ready;
  } sburst_t;

  sburst_t q[$];  // accepted bursts, AR order
  int cur;  // index in q of the burst of the beat on the bus, or -1
  bit drv;  // a beat is offered (RVALID high)
  bit ar_rdy;  // ARREADY of this cycle
  int unsigned arready_p;
  int unsigned rvalid_p;
  int last_id;  // ID of the previous beat, -1 after the end of a burst
  // Statistics
  int unsigned n_ar;
  int unsigned n_beats;
  int unsigned n_switch;  // beats of an ID other than that of an unfinished burst before
  int unsigned n_reorder;  // bursts that started before an older burst had finished

  function new(virtual tb_rddma_if vif, rddma_cfg cfg, rddma_mem mem);
    this.vif = vif;
    this.cfg = cfg;
    this.mem = mem;
    rng = new(64'(cfg.seed) * 64'd7 + 64'd3);
    cur = -1;
    drv = 0;
    ar_rdy = 0;
    last_id = -1;
    new_phase();
  endfunction

  function void new_phase();
    arready_p = rng.range(cfg.arready_lo, cfg.arready_hi);
    rvalid_p  = rng.range(cfg.rvalid_lo, cfg.rvalid_hi);
  endfunction

  function void drive_idle();
    vif.rvalid <= 1'b0;
    vif.rid    <= AXI_RID_W'(rng.next());
    vif.rdata  <= {rng.next(), rng.next()};
    vif.rresp  <= 2'(rng.next());
    vif.rlast  <= 1'(rng.next());
  endfunction

  function void reset();
    q.delete();
    cur = -1;
    drv = 0;
    ar_rdy = 0;
    last_id = -1;
    vif.arready <= 1'b0;
    drive_idle();
  endfunction

  // One cycle: the values of the cycle that ended at this edge are in vif.
  function void step(longint unsigned now);
    sburst_t s;
    int cand[$];
    int pick;
    bit [AXI_AW-1:0] a;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    if ((now % cfg.phase_len) == 0) new_phase();
    // AR
    if (ar_rdy && vif.arvalid === 1'b1) begin
      s.id = int'(vif.arid);
      s.addr = vif.araddr & ~AXI_AW'(cfg.bb - 1);
      s.len = int'(vif.arlen) + 1;
      s.beat = 0;
      s.t_ready = now + longint'(rng.range(cfg.lat_min, cfg.lat_max));
      q.push_back(s);
      n_ar++;
    end
    ar_rdy = rng.pct(arready_p);
    vif.arready <= ar_rdy;
    // R: the beat on the bus is taken
    if (drv && vif.rready === 1'b1) begin
      drv = 0;
      n_beats++;
      q[cur].beat++;
      last_id = int'(q[cur].id);
      if (q[cur].beat == q[cur].len) begin
        q.delete(cur);
        cur = -1;
        last_id = -1;
      end
    end
    if (drv) return;  // held until RREADY
    // Next beat
    pick = -1;
    if (cur >= 0 && (!cfg.interleave || rng.pct(50))) begin
      pick = cur;
    end else begin
      foreach (q[i]) begin
        if (q[i].t_ready <= now) cand.push_back(i);
        if (!cfg.reorder) break;
      end
      if (cand.size() > 0) pick = cand[rng.range(0, cand.size()-1)];
    end
    if (pick < 0 || !rng.pct(rvalid_p)) begin
      drive_idle();
      return;
    end
    if (pick != cur && last_id >= 0) n_switch++;
    if (q[pick].beat == 0 && pick != 0) n_reorder++;
    cur = pick;
    a   = AXI_AW'(q[cur].addr + AXI_AW'(q[cur].beat * cfg.bb));
    vif.rvalid <= 1'b1;
    vif.rid <= AXI_RID_W'(q[cur].id);
    vif.rdata <= mem.beat(a);
    vif.rresp <= mem.resp(a);
    vif.rlast <= (q[cur].beat == q[cur].len - 1);
    drv = 1;
  endfunction
endclass
