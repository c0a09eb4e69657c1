// dbg_trace_model: reference model of the trace window (0x800 - 0xBFF) and its event queue,
//   written from the register map (doc/registers.rst, "Trace", "Events that happen in one
//   cycle") and the trace section of doc/units/vtm_dbg.rst; addresses and fields are typed in
//   from the register map.
// Function: one call of step() per core cycle with the request and the events of that cycle.
//   It answers the request from the state of the cycle (due one cycle later) and applies the
//   cycle's effects at its end, as the unit page has them:
//   - an event passes when EN is 1, the trace is not full in stop mode, and the filter's bits
//     of its kind and of its ring are 1; per class the lowest passing source is loaded with the
//     timestamp of the cycle into the class's queue register when the register is empty or is
//     granted in this cycle; every other passing event of the class is dropped;
//   - a round-robin arbiter (vtm_rr_arb's contract: the lowest requester at or above the one
//     after the last grant, else the lowest) moves one queued event per cycle into the write
//     register, which writes the RAM at TRACE_WPTR in the next cycle, in wrap mode always, in
//     stop mode only while TRACE_COUNT is below the depth; the write that brings the count to
//     the depth raises the trace-full pulse (seen in the first cycle with FULL set);
//   - the drops of a cycle are added to the saturating TRACE_DROPPED three cycles later
//     (registered per class, summed, added); CLEAR discards those not yet added;
//   - a change of TRACE_RPTR (write, TRACE_DATA2 read, CLEAR) loads the entry in the next cycle
//     (the RAM contents before that cycle's write); TRACE_DATA0 - 2 show the loaded entry.
//   A request, a register write and CLEAR act at the end of their cycle. Not specified, and
//   taken as the RTL's common cells do: the arbiter's priority is kept by CLEAR. An entry
//   written in the cycle of a CLEAR may or may not reach the RAM: that address is unknown.
// Included in tb_dbg_trace (module scope: NCLS, NUM_RINGS, DEPTH, the port types).
class dbg_trace_model;
  localparam logic [11:0] ACtrl = 12'h800;
  localparam logic [11:0] AFilter = 12'h804;
  localparam logic [11:0] AStatus = 12'h808;
  localparam logic [11:0] AWptr = 12'h80C;
  localparam logic [11:0] ACount = 12'h810;
  localparam logic [11:0] ADropped = 12'h814;
  localparam logic [11:0] ARptr = 12'h818;
  localparam logic [11:0] AData0 = 12'h820;
  localparam logic [11:0] AData1 = 12'h824;
  localparam logic [11:0] AData2 = 12'h828;
  localparam logic [31:0] FilterReset = 32'h00FF_01FF;

  typedef struct {
    bit [31:0] ts;
    bit [3:0]  kind;
    bit [2:0]  ring;
    bit        engine;
    bit [15:0] tag;
    bit [19:0] arg;
  } entry_t;

  // Registers and queue.
  bit en, wrap;
  bit [31:0] filter;
  int unsigned rptr, wptr, count;
  bit wrapped;
  bit [31:0] tstamp;
  longint unsigned dropped;
  int unsigned drop_p1, drop_p2;  // drops not yet added (one and two cycles old)
  bit qv[NCLS];
  entry_t qe[NCLS];
  int unsigned arb_next;  // requesters at or above this index come first
  bit wv;
  entry_t we;
  bit pulse;  // expected trace_full_o in this cycle
  entry_t ram[DEPTH];
  bit ram_known[DEPTH];
  entry_t rd_entry;
  bit rd_known;
  bit load_pending;
  // Answer due in this cycle.
  bit rsp_due;
  bit [31:0] rsp_data;
  bit rsp_err;
  bit rsp_data_known;
  // Coverage of the run.
  longint unsigned n_passed;  // events that passed the filter while recording
  longint unsigned n_drop_multi;  // dropped: another source of the class in the same cycle
  longint unsigned n_drop_full;  // dropped: the class register full
  longint unsigned n_filtered;  // not recorded: filter
  longint unsigned n_off;  // not recorded: EN 0
  longint unsigned n_refused;  // not recorded: full in stop mode
  longint unsigned n_written;  // RAM writes
  longint unsigned n_discarded;  // write register entries discarded (stop mode, full)
  longint unsigned n_overwrite;  // RAM writes over an entry in wrap mode
  longint unsigned n_data;  // TRACE_DATA answers compared with a known entry
  int unsigned n_pulses;
  int unsigned n_clears;
  int unsigned n_sat_cycles;  // cycles with TRACE_DROPPED at 2^32 - 1

  function new();
    for (int unsigned i = 0; i < DEPTH; i++) ram_known[i] = 0;
    arb_next = 0;
    reset();
  endfunction

  function void reset();
    en = 0;
    wrap = 0;
    filter = FilterReset;
    rptr = 0;
    wptr = 0;
    count = 0;
    wrapped = 0;
    tstamp = 0;
    dropped = 0;
    drop_p1 = 0;
    drop_p2 = 0;
    for (int unsigned c = 0; c < NCLS; c++) qv[c] = 0;
    arb_next = 0;
    wv = 0;
    pulse = 0;
    rd_known = 0;
    load_pending = 0;
    rsp_due = 0;
    // The RAM has no reset; its contents are not relied on after one.
    for (int unsigned i = 0; i < DEPTH; i++) ram_known[i] = 0;
  endfunction

  function bit [31:0] data1(entry_t e);
    return {e.tag, 8'h00, e.engine, e.ring, e.kind};
  endfunction

  function void answer(vtm_reg_req_t req);
    bit ro;
    bit known;
    bit [31:0] d;
    rsp_due = 1;
    rsp_err = 0;
    rsp_data_known = 1;
    ro = 1;
    d = '0;
    case (req.addr)
      ACtrl: begin
        d  = {30'b0, wrap, en};
        ro = 0;
      end
      AFilter: begin
        d  = filter;
        ro = 0;
      end
      AStatus: d = {30'b0, wrapped, count == DEPTH};
      AWptr: d = wptr;
      ACount: d = count;
      ADropped: d = dropped[31:0];
      ARptr: begin
        d  = rptr;
        ro = 0;
      end
      AData0: d = rd_entry.ts;
      AData1: d = data1(rd_entry);
      AData2: d = {12'b0, rd_entry.arg};
      default: rsp_err = 1;
    endcase
    if (!rsp_err && req.write && ro) rsp_err = 1;
    if (rsp_err || req.write) d = '0;
    known = 1;
    if (!rsp_err && !req.write && (req.addr == AData0 || req.addr == AData1 ||
                                   req.addr == AData2)) begin
      known = rd_known;
      if (known) n_data++;
    end
    rsp_data = d;
    rsp_data_known = known;
  endfunction

  function int unsigned arb_grant();
    for (int unsigned c = arb_next; c < NCLS; c++) if (qv[c]) return c;
    for (int unsigned c = 0; c < NCLS; c++) if (qv[c]) return c;
    return NCLS;
  endfunction

  function void step(bit valid, vtm_reg_req_t req, logic [NCLS-1:0][NUM_RINGS-1:0] ev_valid,
                     vtm_trc_evt_t [NCLS-1:0][NUM_RINGS-1:0] ev);
    bit [31:0] m;
    bit [31:0] w1;
    bit full;
    bit recording;
    bit clear;
    bit ram_we;
    int unsigned grant;
    int unsigned drops;
    bit load[NCLS];
    entry_t load_e[NCLS];
    int unsigned wptr_old;

    rsp_due = 0;
    if (valid) answer(req);
    for (int unsigned b = 0; b < 4; b++) m[8*b+:8] = {8{req.strb[b]}};
    w1 = req.wdata & m;
    clear = valid && req.write && req.addr == ACtrl && w1[2];

    full = (count == DEPTH);
    recording = en && !(full && !wrap);
    grant = arb_grant();

    // Classes: filter, lowest passing source, queue register, drops.
    drops = 0;
    for (int unsigned c = 0; c < NCLS; c++) begin
      int unsigned n = 0;
      load[c] = 0;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        bit pass;
        if (!ev_valid[c][r]) continue;
        pass = filter[ev[c][r].kind] && filter[16+ev[c][r].ring];
        if (!pass) begin
          n_filtered++;
          continue;
        end
        if (!en) begin
          n_off++;
          continue;
        end
        if (!recording) begin
          n_refused++;
          continue;
        end
        n_passed++;
        if (n == 0) begin
          load_e[c].ts = tstamp;
          load_e[c].kind = ev[c][r].kind;
          load_e[c].ring = ev[c][r].ring;
          load_e[c].engine = ev[c][r].engine;
          load_e[c].tag = ev[c][r].tag;
          load_e[c].arg = ev[c][r].arg;
        end
        n++;
      end
      if (n > 0) begin
        if (!qv[c] || grant == c) begin
          load[c] = 1;
          drops += n - 1;
          n_drop_multi += n - 1;
        end else begin
          drops += n;
          n_drop_full += n;
        end
      end
    end

    // Entry load of the read port (the RAM before this cycle's write).
    if (load_pending) begin
      rd_entry = ram[rptr];
      rd_known = ram_known[rptr];
    end
    load_pending = 0;

    // RAM write from the write register.
    wptr_old = wptr;
    ram_we = wv && (wrap || !full);
    pulse = 0;
    if (wv && !ram_we) n_discarded++;
    if (ram_we) begin
      if (full) n_overwrite++;
      n_written++;
      ram[wptr] = we;
      ram_known[wptr] = 1;
      wptr = (wptr + 1) % DEPTH;
      if (!full) begin
        count++;
        pulse = (count == DEPTH);
      end else begin
        wrapped = 1;
      end
    end

    // Write register and queue registers.
    wv = (grant < NCLS);
    if (grant < NCLS) begin
      we = qe[grant];
      qv[grant] = 0;
      arb_next = grant + 1;
    end
    for (int unsigned c = 0; c < NCLS; c++) begin
      if (load[c]) begin
        qv[c] = 1;
        qe[c] = load_e[c];
      end
    end

    // Dropped events: added three cycles after they happened.
    dropped += drop_p2;
    if (dropped > 64'hFFFF_FFFF) dropped = 64'hFFFF_FFFF;
    drop_p2 = drop_p1;
    drop_p1 = drops;
    if (dropped == 64'hFFFF_FFFF) n_sat_cycles++;

    tstamp++;

    // Register writes and the read pointer.
    if (valid && req.write) begin
      case (req.addr)
        ACtrl: begin
          if (req.strb[0]) begin
            en   = req.wdata[0];
            wrap = req.wdata[1];
          end
        end
        AFilter: filter = (w1 | (filter & ~m)) & 32'h00FF_FFFF;
        ARptr: begin
          rptr = (w1 | (rptr & ~m)) % DEPTH;
          load_pending = 1;
        end
        default: ;
      endcase
    end
    if (valid && !req.write && req.addr == AData2) begin
      rptr = (rptr + 1) % DEPTH;
      load_pending = 1;
    end
    if (clear) begin
      n_clears++;
      if (ram_we) ram_known[wptr_old] = 0;
      wptr = 0;
      count = 0;
      wrapped = 0;
      tstamp = 0;
      dropped = 0;
      drop_p1 = 0;
      drop_p2 = 0;
      for (int unsigned c = 0; c < NCLS; c++) qv[c] = 0;
      wv = 0;
      pulse = 0;
      rptr = 0;
      load_pending = 1;
    end
    if (pulse) n_pulses++;
  endfunction
endclass
