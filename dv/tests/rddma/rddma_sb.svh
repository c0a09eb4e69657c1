// rddma_sb: monitor and scoreboard of the read DMA, on the unit's ports only.
// Function, every cycle:
//   - Command port: an accepted command gets its expected bursts from the reference model, in
//     acceptance order.
//   - AR: while ARVALID is high, ARLEN 0 .. 15, ARSIZE log2(AXI_DW/8), ARBURST INCR, ARADDR
//     beat aligned and the burst within one 4 KB page; at the transfer the burst is the next
//     expected one (address and length: bursts in command order, the split of the reference),
//     its ARID has no burst in flight, ARCACHE and ARPROT equal an AXI_ATTR value held between
//     the command's acceptance and the first cycle of ARVALID, and at most 16 bursts are in
//     flight. A command accepted while no burst waits for issue and a read ID is free has its
//     first ARVALID at most 2 cycles later (unit page, "Latency and throughput").
//   - R: each transfer is matched by RID to its burst; the beat's expected output (reference
//     model, with the RRESP that was sent) joins the list of outputs owed; at RLAST the ID is
//     free again, and a tile burst with a failing beat owes one error pulse.
//   - Outputs: every tile beat (the engine's strobe), descriptor beat (valid and ready) and error
//     pulse must equal an owed output (tile data on the valid lanes, descriptor data whole); the
//     first equal one is taken, and no older output of the same burst may still be owed (beats
//     of a burst in order). With check_latency, an output owed for more than lat_bound cycles
//     after its R beat is an error.
//   - Throughput: in a test without descriptor back-pressure RREADY is high whenever RVALID is
//     (one R beat per cycle).
//   - Back-pressure: counts cycles with the descriptor beat held (valid, not ready) and those in
//     which RREADY is low with RVALID high meanwhile.
//   - Reset (rst_n low): ARVALID, the tile strobes, descriptor valid and the error pulse are low;
//     the bursts and outputs owed are forgotten (the unit must not deliver them afterwards).
//   - Progress: with bursts to issue, in flight or outputs owed, some command, AR or R transfer
//     within every 5,000 cycles, else the test fails at once (the cycle watchdog of the top
//     catches any other hang).
// At the end (finish()): nothing expected or owed is left, no burst in flight, and the beats
// delivered since the last reset are those of the commands accepted since then.
class rddma_sb;
  virtual tb_rddma_if vif;
  rddma_cfg cfg;
  rddma_ref rf;
  rddma_mem mem;

  rddma_burst exp_q[$];  // bursts expected, not yet issued
  rddma_burst id_tab[AXI_RD_IDS];
  rddma_beat owed[$];  // outputs owed, in R order
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned n_ar;
  int unsigned n_cmd_acc;
  longint unsigned ar_since;  // first cycle of the present ARVALID
  bit ar_wait;
  bit ar_bad_reported;
  bit was_reset;
  rddma_burst lat_burst;  // first burst of a command accepted with the AR channel idle
  longint unsigned lat_deadline;
  longint unsigned last_progress;
  // AXI_ATTR history: value and the first cycle it held
  longint unsigned attr_t[$];
  bit [6:0] attr_v[$];
  int unsigned errors;
  // Statistics
  int unsigned n_desc;
  int unsigned n_tile;
  int unsigned n_unal_start;
  int unsigned n_unal_end;
  int unsigned n_page_cut;
  int unsigned n_len_cut;
  int unsigned n_wrap;
  int unsigned n_beats;
  int unsigned n_exp_beats;  // beats of the commands accepted since the last reset (reference)
  int unsigned n_out_beats;  // tile and descriptor beats delivered since the last reset
  int unsigned n_resets;
  int unsigned n_lat_cmds;  // commands whose command-to-ARVALID latency was checked
  int unsigned n_tile_out;
  int unsigned n_desc_out;
  int unsigned n_err_out;
  int unsigned n_tile_err_beats;
  int unsigned n_desc_err_beats;
  int unsigned n_ok_tile_bursts;
  int unsigned n_exokay;
  int unsigned n_desc_hold;
  int unsigned n_r_bp;
  int unsigned n_r_stall;
  int unsigned n_attr_change;

  function new(virtual tb_rddma_if vif, rddma_cfg cfg, rddma_ref rf, rddma_mem mem);
    this.vif = vif;
    this.cfg = cfg;
    this.rf = rf;
    this.mem = mem;
    errors = 0;
    outstanding = 0;
    max_outstanding = 0;
    ar_wait = 0;
    ar_bad_reported = 0;
  endfunction

  function void error(longint unsigned now, string msg);
    errors++;
    $display("ERROR cycle %0d: %s", now, msg);
    if (errors >= 20) begin
      $display("%s: too many errors, stopping", cfg.name);
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function bit idle();
    return (exp_q.size() == 0) && (outstanding == 0) && (owed.size() == 0);
  endfunction

  function void on_cmd(longint unsigned now);
    rddma_cmd c;
    int unsigned first;
    c = new();
    c.c = vif.cmd;
    c.serial = n_cmd_acc++;
    c.t_acc = now;
    first = exp_q.size();
    rf.bursts(c, exp_q);
    // Command to ARVALID 2 cycles when nothing is waiting before it and a read ID is free: at
    // most 13 bursts counted in flight leaves one free ID even with two RLAST beats still held
    // in the unit's R skid buffer.
    if (first == 0 && outstanding <= AXI_RD_IDS - 3) begin
      lat_burst = exp_q[0];
      lat_deadline = now + 2;
      n_lat_cmds++;
    end
    n_exp_beats += rf.nbeats(c);
    for (int unsigned i = first; i < exp_q.size(); i++) begin
      if (exp_q[i].len < 16 && i + 1 < exp_q.size()) n_page_cut++;
      if (exp_q[i].len == 16 && i + 1 < exp_q.size()) n_len_cut++;
    end
    if (c.c.dest == FETCH_DESC) begin
      n_desc++;
    end else begin
      n_tile++;
      if (rf.lane0(c) != 0) n_unal_start++;
      if (((rf.lane0(c) + rf.nwords(c)) % cfg.lanes) != 0) n_unal_end++;
    end
    if (48'(c.c.addr) + 48'(c.c.nbytes) > 48'(1) << AXI_AW) n_wrap++;
  endfunction

  function bit attr_ok(longint unsigned t0, longint unsigned t1, bit [6:0] v);
    // values held at some cycle in t0 .. t1
    for (int i = attr_t.size() - 1; i >= 0; i--) begin
      if (attr_t[i] <= t1 && attr_v[i] == v) return 1;
      if (attr_t[i] <= t0) break;
    end
    return 0;
  endfunction

  function void check_ar(longint unsigned now);
    bit [12:0] end_off;
    string why;
    rddma_burst e;
    int unsigned id;
    if (vif.arvalid !== 1'b1) return;
    if (!ar_wait) begin
      ar_wait = 1;
      ar_since = now;
      ar_bad_reported = 0;
      if (exp_q.size() > 0 && exp_q[0] == lat_burst) lat_burst = null;
    end
    end_off = 13'(vif.araddr[11:0]) + 13'((32'(vif.arlen) + 1) * cfg.bb);
    if (!ar_bad_reported && (vif.arlen > 8'd15 || vif.arsize != 3'($clog2(
            cfg.bb
        )) || vif.arburst != AXI_BURST_INCR || (vif.araddr & AXI_AW'(cfg.bb - 1)) != 0 ||
            end_off > 13'd4096)) begin
      ar_bad_reported = 1;
      why = (end_off > 13'd4096) ? "crosses a 4 KB boundary" : "length, size, type or alignment";
      error(now, $sformatf(
            "illegal AR: araddr 0x%010h arlen %0d arsize %0d arburst %0d (%s)",
            vif.araddr,
            vif.arlen,
            vif.arsize,
            vif.arburst,
            why
            ));
    end
    if (vif.arready !== 1'b1) return;
    // Transfer
    ar_wait = 0;
    n_ar++;
    id = int'(vif.arid);
    if (exp_q.size() == 0) begin
      error(now, $sformatf(
            "AR 0x%010h len %0d id %0d: no burst expected", vif.araddr, int'(vif.arlen) + 1, id));
      e = new();
      e.cmd = null;
    end else begin
      e = exp_q.pop_front();
      if (e.addr != vif.araddr || e.len != int'(vif.arlen) + 1) begin
        error(now, $sformatf(
              "AR 0x%010h len %0d, expected %s", vif.araddr, int'(vif.arlen) + 1, e.sprint()));
        e.cmd = null;
      end else if (!attr_ok(e.cmd.t_acc, ar_since, {vif.arcache, vif.arprot})) begin
        error(now, $sformatf(
              "ARCACHE %h ARPROT %h not the AXI_ATTR of this burst (%s)",
              vif.arcache,
              vif.arprot,
              e.sprint()
              ));
      end
    end
    e.addr = vif.araddr;
    e.len = int'(vif.arlen) + 1;
    e.id = id;
    e.t_ar = now;
    e.serial = n_ar;
    e.beat = 0;
    e.any_err = 0;
    if (id_tab[id] != null) begin
      error(now, $sformatf(
            "ARID %0d reused while its burst is in flight (%s)", id, id_tab[id].sprint()));
    end else begin
      outstanding++;
    end
    id_tab[id] = e;
    if (outstanding > AXI_RD_IDS) begin
      error(now, $sformatf("%0d bursts in flight, limit %0d", outstanding, AXI_RD_IDS));
    end
    if (outstanding > max_outstanding) max_outstanding = outstanding;
  endfunction

  function void check_r(longint unsigned now);
    rddma_burst  b;
    rddma_beat   o;
    int unsigned id;
    if (vif.rvalid !== 1'b1 || vif.rready !== 1'b1) return;
    n_beats++;
    id = int'(vif.rid);
    b  = id_tab[id];
    if (b == null) begin
      error(now, $sformatf("testbench: R beat for ID %0d with no burst in flight", id));
      return;
    end
    if (vif.rlast !== (b.beat == b.len - 1)) begin
      error(now, $sformatf("testbench: RLAST %b on beat %0d of %s", vif.rlast, b.beat, b.sprint()));
    end
    if (vif.rresp[1]) b.any_err = 1;
    if (vif.rresp == AXI_RESP_EXOKAY) n_exokay++;
    if (b.cmd != null) begin
      o = rf.beat(b.cmd, b.k0 + b.beat, vif.rresp);
      if (((o.data ^ vif.rdata) & o.mask) != 0) begin
        error(now, $sformatf("testbench: R data %h, memory %h (%s)", vif.rdata, o.data, b.sprint()
              ));
      end
      o.burst = b;
      o.bidx  = b.beat;
      o.t_r   = now;
      owed.push_back(o);
      if (vif.rresp[1]) begin
        if (b.cmd.c.dest == FETCH_TILE) n_tile_err_beats++;
        else n_desc_err_beats++;
      end
    end
    b.beat++;
    if (vif.rlast === 1'b1 || b.beat == b.len) begin
      id_tab[id] = null;
      outstanding--;
      if (b.cmd != null && b.cmd.c.dest == FETCH_TILE) begin
        if (b.any_err) begin
          o = rf.err_pulse(b);
          o.t_r = now;
          owed.push_back(o);
        end else begin
          n_ok_tile_bursts++;
        end
      end
    end
  endfunction

  // Index of the first owed output equal to the observed one, or -1.
  function int find(rddma_beat::kind_e kind, int unsigned eng, vtm_tb_beat_t tb, vtm_desc_beat_t db,
                    vtm_rd_err_t e, bit [AXI_DW_MAX-1:0] data);
    foreach (owed[i]) begin
      if (owed[i].kind != kind) continue;
      case (kind)
        rddma_beat::K_TILE:
        if (owed[i].engine == eng && owed[i].tb == tb &&
            ((owed[i].data ^ data) & owed[i].mask) == 0)
          return i;
        rddma_beat::K_DESC:
        if (owed[i].db == db && ((owed[i].data ^ data) & owed[i].mask) == 0) return i;
        default: if (owed[i].e == e) return i;
      endcase
    end
    return -1;
  endfunction

  function string oldest(rddma_beat::kind_e kind);
    foreach (owed[i]) begin
      if (owed[i].kind == kind) begin
        return $sformatf("oldest owed: %s from %s", owed[i].sprint(), owed[i].burst.sprint());
      end
    end
    return "nothing of this kind owed";
  endfunction

  function void take(longint unsigned now, int i, string what);
    for (int j = 0; j < i; j++) begin
      if (owed[j].burst == owed[i].burst && owed[j].kind == owed[i].kind) begin
        error(now, $sformatf(
              "%s delivered before beat %0d of the same burst (%s)",
              what,
              owed[j].bidx,
              owed[i].burst.sprint()
              ));
        break;
      end
    end
    owed.delete(i);
  endfunction

  function void check_out(longint unsigned now);
    rddma_beat o;
    vtm_tb_beat_t tb;
    vtm_desc_beat_t db;
    vtm_rd_err_t e;
    int i;
    int eng;
    bit [AXI_DW_MAX-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j < cfg.lanes; j++) mask[32*j+:32] = '1;
    tb = '0;
    db = '0;
    e  = '0;
    // Tile beats
    if (vif.tb_valid !== '0) begin
      eng = -1;
      for (int unsigned q = 0; q < QR_LIMIT; q++) begin
        if (vif.tb_valid[q] === 1'b1) eng = (eng == -1) ? int'(q) : -2;
      end
      if (eng < 0 || eng >= int'(cfg.num_qr) || $isunknown(vif.tb_valid)) begin
        error(now, $sformatf(
              "tile beat strobe %b (one engine of %0d expected)", vif.tb_valid, cfg.num_qr));
      end else begin
        tb = vif.tb_beat;
        i  = find(rddma_beat::K_TILE, eng, tb, db, e, vif.tb_data & mask);
        if (i < 0) begin
          o = new();
          o.kind = rddma_beat::K_TILE;
          o.engine = eng;
          o.tb = tb;
          o.data = vif.tb_data;
          o.mask = mask;
          error(now, $sformatf("unexpected %s; %s", o.sprint(), oldest(rddma_beat::K_TILE)));
        end else begin
          take(now, i, "tile beat");
          n_tile_out++;
          n_out_beats++;
        end
      end
    end
    // Descriptor beats
    if (vif.desc_valid === 1'b1 && vif.desc_ready === 1'b1) begin
      db = vif.desc_beat;
      i  = find(rddma_beat::K_DESC, 0, tb, db, e, vif.desc_data & mask);
      if (i < 0) begin
        o = new();
        o.kind = rddma_beat::K_DESC;
        o.db = db;
        o.data = vif.desc_data & mask;
        error(now, $sformatf("unexpected %s; %s", o.sprint(), oldest(rddma_beat::K_DESC)));
      end else begin
        take(now, i, "descriptor beat");
        n_desc_out++;
        n_out_beats++;
      end
    end
    if (vif.desc_valid === 1'b1 && vif.desc_ready !== 1'b1) begin
      n_desc_hold++;
      if (vif.rvalid === 1'b1 && vif.rready !== 1'b1) n_r_bp++;
    end
    // One R beat per cycle: without descriptor back-pressure in the test, RREADY is never low
    // while RVALID is high.
    if (cfg.desc_ready_lo == 100 && cfg.desc_stall_pm == 0 && vif.rvalid === 1'b1 &&
        vif.rready !== 1'b1) begin
      n_r_stall++;
      if (n_r_stall == 1) error(now, "RREADY low with RVALID high and no descriptor back-pressure");
    end
    // Error pulses
    if (vif.err_valid === 1'b1) begin
      e = vif.err;
      i = find(rddma_beat::K_ERR, 0, tb, db, e, '0);
      if (i < 0) begin
        error(now, $sformatf(
              "unexpected error pulse ctx=%0d addr=0x%010h; %s",
              e.ctx,
              e.addr,
              oldest(
                  rddma_beat::K_ERR
              )
              ));
      end else begin
        take(now, i, "error pulse");
        n_err_out++;
      end
    end else if (vif.err_valid !== 1'b0) begin
      error(now, $sformatf("error pulse valid is %b", vif.err_valid));
    end
    // Latency
    if (cfg.check_latency) begin
      for (int j = owed.size() - 1; j >= 0; j--) begin
        if (now - owed[j].t_r > longint'(cfg.lat_bound)) begin
          error(now, $sformatf(
                "%s (%s) not delivered %0d cycles after its R beat",
                owed[j].sprint(),
                owed[j].burst.sprint(),
                cfg.lat_bound
                ));
          owed.delete(j);
        end
      end
    end
  endfunction

  // In reset: ARVALID and every output strobe low; everything in flight is forgotten.
  function void in_reset(longint unsigned now);
    if (vif.arvalid !== 1'b0 || vif.tb_valid !== '0 || vif.desc_valid !== 1'b0 ||
        vif.err_valid !== 1'b0) begin
      error(now, $sformatf(
            "in reset: arvalid %b tile strobes %b desc valid %b error pulse %b",
            vif.arvalid,
            vif.tb_valid,
            vif.desc_valid,
            vif.err_valid
            ));
    end
    if (!was_reset) n_resets++;
    was_reset = 1;
    exp_q.delete();
    owed.delete();
    foreach (id_tab[i]) id_tab[i] = null;
    outstanding = 0;
    ar_wait = 0;
    lat_burst = null;
    n_exp_beats = 0;
    n_out_beats = 0;
  endfunction

  function void step(longint unsigned now);
    bit [6:0] a;
    if (vif.rst_n !== 1'b1) begin
      in_reset(now);
      return;
    end
    was_reset = 0;
    a = {vif.arcache_reg, vif.arprot_reg};
    if (attr_v.size() == 0 || attr_v[$] != a) begin
      attr_t.push_back(now);
      attr_v.push_back(a);
      n_attr_change++;
    end
    if ((vif.cmd_valid === 1'b1 && vif.cmd_ready === 1'b1) ||
        (vif.arvalid === 1'b1 && vif.arready === 1'b1) ||
        (vif.rvalid === 1'b1 && vif.rready === 1'b1)) begin
      last_progress = now;
    end
    if (!idle() && now - last_progress > 5000) begin
      error(now, $sformatf(
            "no command, AR or R transfer for 5000 cycles: %0d bursts to issue, %0d in flight",
            exp_q.size(),
            outstanding
            ));
      $display("TEST FAILED");
      $fatal(1, "%s: no progress", cfg.name);
    end
    if (vif.cmd_valid === 1'b1 && vif.cmd_ready === 1'b1) on_cmd(now);
    check_ar(now);
    if (lat_burst != null && now >= lat_deadline) begin
      error(now, $sformatf(
            "no ARVALID 2 cycles after %s was accepted with the AR channel idle",
            lat_burst.cmd.sprint()
            ));
      lat_burst = null;
    end
    check_r(now);
    check_out(now);
  endfunction

  function void finish(longint unsigned now);
    if (exp_q.size() != 0) begin
      error(now, $sformatf(
            "%0d expected bursts never issued, first %s", exp_q.size(), exp_q[0].sprint()));
    end
    if (outstanding != 0) error(now, $sformatf("%0d bursts still in flight", outstanding));
    if (n_out_beats != n_exp_beats) begin
      error(now, $sformatf(
            "%0d beats delivered since the last reset, the commands have %0d",
            n_out_beats,
            n_exp_beats
            ));
    end
    foreach (owed[i]) begin
      error(now, $sformatf("never delivered: %s from %s", owed[i].sprint(), owed[i].burst.sprint()
            ));
    end
  endfunction
endclass
