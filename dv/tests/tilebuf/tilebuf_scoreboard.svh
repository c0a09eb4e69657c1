// tilebuf_scoreboard: checks the element stream of the tile buffer against an independent model
// of the input schedule. Tiles leave in command order; tile t gives, for i = 0 .. NR-1, the
// slot elements H[i][0 .. NT-1] then element i of each y vector (tilebuf_tile.sched_elem).
// Every element must carry the sample the read driver wrote there (elements written by an error
// beat excepted: their samples may hold any code), first on the first element, last on the
// last, err equal to the OR of the tile's beat error flags on every element, and the tile's
// header with its first element. Each tile's last transfer must be followed one cycle later by
// one tb_jm_slot_free pulse, and there must be no other pulse. A reset (rst_n low) discards the
// tiles whose command was taken and that have not drained (counted as lost) and the pulses due.
class tilebuf_scoreboard;
  virtual tb_tilebuf_if vif;
  mailbox #(tilebuf_tile) accepted;
  mailbox #(tilebuf_out_item) got;
  tilebuf_monitor mon;
  tilebuf_tile pending[$];
  tilebuf_tile done[$];  // drained tiles, in order
  tilebuf_tile t_flush;
  int unsigned pos;  // output position within pending[0]
  longint unsigned want_free[$];
  int unsigned errors;
  int unsigned n_elems;
  int unsigned n_tiles;
  int unsigned n_lost;  // tiles discarded by a reset
  int unsigned n_err_tiles;
  int unsigned n_free;

  function new(virtual tb_tilebuf_if vif, mailbox#(tilebuf_tile) accepted,
               mailbox#(tilebuf_out_item) got, tilebuf_monitor mon);
    this.vif = vif;
    this.accepted = accepted;
    this.got = got;
    this.mon = mon;
    pos = 0;
    errors = 0;
    n_elems = 0;
    n_tiles = 0;
    n_lost = 0;
    n_err_tiles = 0;
    n_free = 0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("SCOREBOARD ERROR @%0d: %s", vif.cyc, msg);
  endfunction

  function void compare(tilebuf_out_item o);
    tilebuf_tile t;
    int unsigned e;
    bit want_first;
    bit want_last;
    t = pending[0];
    e = t.sched_elem(pos);
    want_first = (pos == 0);
    want_last = (pos == t.elems - 1);
    if (o.data.first !== want_first || o.data.last !== want_last) begin
      error($sformatf(
            "%s pos %0d: first/last %b%b, expected %b%b",
            t.sprint(),
            pos,
            o.data.first,
            o.data.last,
            want_first,
            want_last
            ));
    end
    if (o.data.err !== t.err) begin
      error($sformatf("%s pos %0d: err %b, expected %b", t.sprint(), pos, o.data.err, t.err));
    end
    if (!t.elem_err[e] && o.data.sample !== t.val[e]) begin
      error($sformatf(
            "%s pos %0d (slot element %0d): sample %08h, expected %08h",
            t.sprint(),
            pos,
            e,
            o.data.sample,
            t.val[e]
            ));
    end
    if (want_first) begin
      t.first_offer_cyc = o.offer_cyc;
      t.first_xfer_cyc  = o.xfer_cyc;
      if (o.data.hdr !== t.hdr) begin
        error($sformatf("%s: header %p, expected %p", t.sprint(), o.data.hdr, t.hdr));
      end
    end
    n_elems++;
    pos++;
    if (want_last) begin
      t.last_xfer_cyc = o.xfer_cyc;
      want_free.push_back(o.xfer_cyc + 1);
      done.push_back(t);
      void'(pending.pop_front());
      pos = 0;
      n_tiles++;
      if (t.err) n_err_tiles++;
    end
  endfunction

  function void check_free();
    while (mon.free_cyc.size() > 0) begin
      longint unsigned c;
      c = mon.free_cyc.pop_front();
      n_free++;
      if (want_free.size() == 0) begin
        error($sformatf("slot free pulse at cycle %0d without a drained tile", c));
      end else begin
        longint unsigned w;
        w = want_free.pop_front();
        if (c != w) error($sformatf("slot free pulse at cycle %0d, expected at %0d", c, w));
      end
    end
  endfunction

  task run();
    forever begin
      tilebuf_tile t;
      tilebuf_out_item o;
      @(posedge vif.clk);
      while (accepted.try_get(t)) pending.push_back(t);
      while (got.try_get(
          o
      )) begin
        if (pending.size() == 0) error("element without an accepted tile command");
        else compare(o);
      end
      // A pulse is due one cycle after a last element; both have been seen by now when due.
      if (want_free.size() > 0 && want_free[0] + 1 < vif.cyc) check_free();
      if (!vif.rst_n) flush();
    end
  endtask

  // Reset: the tiles not drained are lost, and so are the credit pulses not yet given.
  function void flush();
    while (accepted.try_get(t_flush)) n_lost++;
    n_lost += pending.size();
    pending.delete();
    want_free.delete();
    mon.free_cyc.delete();
    pos = 0;
  endfunction

  // End-of-test checks: every pulse accounted for.
  function void final_check();
    check_free();
    if (want_free.size() != 0) begin
      error($sformatf("%0d slot free pulses missing", want_free.size()));
    end
    if (pending.size() != 0) error($sformatf("%0d tiles not drained", pending.size()));
  endfunction
endclass
