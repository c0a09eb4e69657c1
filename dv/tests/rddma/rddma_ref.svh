// rddma_ref: reference model of the read DMA, from the unit page ("Contract", "Command
// splitter") and the interface chapter ("Read path", "AXI4 rules of the DMA units").
// Function: for a fetch command, the bursts the unit must issue and the output each beat of the
//   command must produce.
//   - The command covers the words addr .. addr + nbytes - 4. Its beats start at the beat-aligned
//     address at or below addr: lane0 = (addr / 4) mod L, beats = ceil((lane0 + nbytes/4) / L);
//     beat k is at base + k * AXI_DW/8 (modulo 2^40).
//   - Bursts in order from the first beat, each min(16, beats left, beats to the next 4 KB
//     boundary) beats long, INCR, full width.
//   - Lane j of beat k carries word k * L + j - lane0 of the fetch; it is valid when that word
//     index is in 0 .. nbytes/4 - 1.
//   - Tile beat: engine, slot of the command, elem_lane0 = elem - lane0 + k * L modulo 2^5, the
//     valid lanes (lanes at and above L are 0), err = RRESP[1] of the beat; the data port holds
//     the beat (lane j in bits 32j+31:32j); only the valid lanes are compared.
//   - Descriptor beat: ring, beat = index of the AXI beat within the 64-byte aligned descriptor,
//     last on the command's last beat, err = RRESP[1]; the whole beat is compared.
//   - A tile burst with a failing beat owes one error pulse {ctx, ARADDR}; a descriptor burst
//     none.
class rddma_ref;
  rddma_cfg cfg;
  rddma_mem mem;

  function new(rddma_cfg cfg, rddma_mem mem);
    this.cfg = cfg;
    this.mem = mem;
  endfunction

  function int unsigned lane0(rddma_cmd c);
    return int'((c.c.addr >> 2) % AXI_AW'(cfg.lanes));
  endfunction

  function int unsigned nwords(rddma_cmd c);
    return int'(c.c.nbytes) / 4;
  endfunction

  function int unsigned nbeats(rddma_cmd c);
    return (lane0(c) + nwords(c) + cfg.lanes - 1) / cfg.lanes;
  endfunction

  function bit [AXI_AW-1:0] beat_addr(rddma_cmd c, int unsigned k);
    bit [AXI_AW-1:0] base;
    base = c.c.addr & ~AXI_AW'(cfg.bb - 1);
    return AXI_AW'(base + AXI_AW'(k) * AXI_AW'(cfg.bb));
  endfunction

  // The command's bursts, appended to q.
  function void bursts(rddma_cmd c, ref rddma_burst q[$]);
    bit [AXI_AW-1:0] ba;
    int unsigned left;
    int unsigned k;
    int unsigned to_page;
    int unsigned n;
    rddma_burst b;
    left = nbeats(c);
    k = 0;
    ba = beat_addr(c, 0);
    while (left > 0) begin
      to_page = (4096 - int'(ba[11:0])) / cfg.bb;
      n = 16;
      if (left < n) n = left;
      if (to_page < n) n = to_page;
      b = new();
      b.cmd = c;
      b.addr = ba;
      b.len = n;
      b.k0 = k;
      q.push_back(b);
      ba = AXI_AW'(ba + AXI_AW'(n * cfg.bb));
      k += n;
      left -= n;
    end
  endfunction

  function bit [BEAT_LANES_MAX-1:0] lane_valid(rddma_cmd c, int unsigned k);
    bit [BEAT_LANES_MAX-1:0] v;
    int w;
    v = '0;
    for (int unsigned j = 0; j < cfg.lanes; j++) begin
      w = int'(k * cfg.lanes + j) - int'(lane0(c));
      v[j] = (w >= 0) && (w < int'(nwords(c)));
    end
    return v;
  endfunction

  // Output owed by beat k of command c, answered with RRESP rresp.
  function rddma_beat beat(rddma_cmd c, int unsigned k, bit [1:0] rresp);
    rddma_beat o;
    bit [BEAT_LANES_MAX-1:0] v;
    bit [AXI_AW-1:0] a;
    o = new();
    a = beat_addr(c, k);
    o.data = mem.beat(a);
    if (c.c.dest == FETCH_TILE) begin
      o.kind = rddma_beat::K_TILE;
      v = lane_valid(c, k);
      o.engine = int'(c.c.engine);
      o.tb.engine = c.c.engine;
      o.tb.slot = c.c.slot;
      o.tb.elem_lane0 = TB_ELEM_W'(int'(c.c.elem) - int'(lane0(c)) + int'(k * cfg.lanes));
      o.tb.lane_valid = v;
      o.tb.err = rresp[1];
      o.mask = '0;
      for (int unsigned j = 0; j < cfg.lanes; j++) begin
        if (v[j]) o.mask[32*j+:32] = '1;
      end
    end else begin
      o.kind = rddma_beat::K_DESC;
      o.db.ring = c.c.ring;
      o.db.beat = 3'(int'(a[5:0]) / cfg.bb);
      o.db.last = (k == nbeats(c) - 1);
      o.db.err = rresp[1];
      o.mask = '0;
      for (int unsigned j = 0; j < cfg.lanes; j++) o.mask[32*j+:32] = '1;
    end
    return o;
  endfunction

  function rddma_beat err_pulse(rddma_burst b);
    rddma_beat o;
    o = new();
    o.kind = rddma_beat::K_ERR;
    o.burst = b;
    o.e.ctx = b.cmd.c.ctx;
    o.e.addr = b.addr;
    return o;
  endfunction
endclass
