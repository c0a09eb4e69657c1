// tilebuf_scoreboard: checks both outputs of the tile buffer against an independent model of
// the slot layout and the input schedule.
//   QR port      TILE_H tiles in command order; tile t gives, for i = 0 .. NR-1, the slot
//                elements H[i][0 .. NT-1] then element i of each y vector
//                (tilebuf_tile.sched_elem); every element carries the sample the read driver
//                wrote there, first on the first element, last on the last, err equal to the OR
//                of the tile's beat error flags, and the tile's header with its first element.
//   replay port  TILE_Y tiles in command order; y vector k of tile t carries the tile's header,
//                vec = k, last on the last vector, err as above, y[i] equal to the sample of
//                slot element TB_Y_OFFSET + k * NR + i for i < NR, element by element, and zero
//                for i >= NR.
// Elements written by an error beat are exempt from the sample comparison (any code is legal).
// Command order across the ports (check_order): tiles of one kind leave in command order (the
// pending queues); a TILE_Y tile is not offered (its first vector) before an older TILE_H tile,
// unless only that tile's own port, busy with the tile before it, held it back. A TILE_H tile may
// start before older TILE_Y tiles (the unit's contract: those wait at the replay for their
// group's record, so strict order would hold the next group's H for the QR engine's latency).
// Slot credits (check_free): each tile's last transfer is followed by
// exactly one tb_jm_slot_free pulse with its slot, one cycle later, or later only while every
// cycle in between carries another slot's pulse; no other pulse. A reset
// (rst_n low) discards the tiles whose command was taken and that have not drained (counted as
// lost) and the pulses due.
class tilebuf_scoreboard;
  virtual tb_tilebuf_if vif;
  mailbox #(tilebuf_tile) accepted;
  mailbox #(tilebuf_out_item) got;
  mailbox #(tilebuf_rep_item) got_rep;
  tilebuf_monitor mon;
  tilebuf_tile pending[$];  // TILE_H tiles not drained
  tilebuf_tile pending_y[$];  // TILE_Y tiles not drained
  tilebuf_tile order[$];  // tiles since the last reset, in command order
  tilebuf_tile done[$];  // drained tiles, in order
  tilebuf_tile t_flush;
  tilebuf_tile want_tile[$];  // released tiles whose pulse is due
  int unsigned pos;  // output position within pending[0]
  int unsigned ypos;  // vector within pending_y[0]
  int unsigned n_cmd;
  int unsigned errors;
  int unsigned n_elems;
  int unsigned n_vecs;
  int unsigned n_tiles;
  int unsigned n_tiles_y;
  int unsigned n_lost;  // tiles discarded by a reset
  int unsigned n_err_tiles;
  int unsigned n_free;
  int unsigned n_free_late;  // pulses later than one cycle after the release (releases queued)
  int unsigned n_overlap;  // TILE_Y tiles offered while an older TILE_H tile was streaming
  int unsigned n_order_port;  // older tiles of the other kind held back only by their own port
  int unsigned n_order_err;
  int unsigned n_order_err_h;  // of them, a TILE_H tile before an older TILE_Y tile
  longint unsigned pulse_hist[$];  // cycles of the latest slot free pulses

  function new(virtual tb_tilebuf_if vif, mailbox#(tilebuf_tile) accepted,
               mailbox#(tilebuf_out_item) got, mailbox#(tilebuf_rep_item) got_rep,
               tilebuf_monitor mon);
    this.vif = vif;
    this.accepted = accepted;
    this.got = got;
    this.got_rep = got_rep;
    this.mon = mon;
    pos = 0;
    ypos = 0;
    n_cmd = 0;
    errors = 0;
    n_elems = 0;
    n_vecs = 0;
    n_tiles = 0;
    n_tiles_y = 0;
    n_lost = 0;
    n_err_tiles = 0;
    n_free = 0;
    n_free_late = 0;
    n_overlap = 0;
    n_order_port = 0;
    n_order_err = 0;
    n_order_err_h = 0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("SCOREBOARD ERROR @%0d: %s", vif.cyc, msg);
  endfunction

  // A tile's first element or vector was offered at cycle c.
  function void check_start(tilebuf_tile t, longint unsigned c);
    t.first_offer_cyc = c;
    t.started = 1;
  endfunction

  // Command order across the two ports, for the tiles since the last reset (list in command
  // order): a tile T first offered at cycle c must not overtake an older tile O of the other
  // kind. O is in order when it was offered by c, or when by c all of O's beats had been
  // presented and O's port was still busy at c with the tile before O on that port (its last
  // transfer at c - 1 or later: a tile occupies its read port for one cycle more than its
  // transfers, as the unit contract gives E + 1 cycles for E elements), so that only its own
  // port held O back. Tiles not yet offered are
  // skipped when part (a reset) is undecided; at the end of a test every tile is offered.
  function void check_order(tilebuf_tile list[$], bit at_end);
    tilebuf_tile prev_h;
    tilebuf_tile prev_y;
    prev_h = null;
    prev_y = null;
    foreach (list[n]) begin
      tilebuf_tile t;
      t = list[n];
      t.prev_same = (t.kind == TILE_H) ? prev_h : prev_y;
      if (t.kind == TILE_H) prev_h = t;
      else prev_y = t;
    end
    foreach (list[n]) begin
      tilebuf_tile t;
      t = list[n];
      if (!t.started) continue;
      if (t.kind == TILE_H) continue;  // may overtake older TILE_Y tiles (see above)
      for (int k = n - 1; k >= 0; k--) begin
        tilebuf_tile o;
        bit busy;
        o = list[k];
        if (o.kind == t.kind) continue;
        if (o.started && o.first_offer_cyc <= t.first_offer_cyc) break;
        if (!o.started && !at_end) continue;
        busy = o.prev_same != null && o.prev_same.drained &&
            o.prev_same.last_xfer_cyc + 1 >= t.first_offer_cyc;
        if (!(o.last_beat_cyc < t.first_offer_cyc && busy)) begin
          n_order_err++;
          if (t.kind == TILE_H) n_order_err_h++;
          error($sformatf(
                "%s offered at cycle %0d before the older %s (%s, last beat at %0d)",
                t.sprint(),
                t.first_offer_cyc,
                o.sprint(),
                o.started ? $sformatf(
                    "offered at %0d", o.first_offer_cyc
                ) : "never offered",
                o.last_beat_cyc
                ));
        end else begin
          n_order_port++;
        end
      end
      // TILE_Y started while an older TILE_H tile still streams into the QR engine.
      if (t.kind == TILE_Y) begin
        for (int k = n - 1; k >= 0; k--) begin
          if (list[k].kind == TILE_H) begin
            if (list[k].started && list[k].first_offer_cyc <= t.first_offer_cyc &&
                list[k].last_xfer_cyc > t.first_offer_cyc) begin
              n_overlap++;
            end
            break;
          end
        end
      end
    end
  endfunction

  function void release_tile(tilebuf_tile t, longint unsigned c);
    t.last_xfer_cyc = c;
    t.drained = 1;
    want_tile.push_back(t);
    done.push_back(t);
    n_tiles++;
    if (t.err) n_err_tiles++;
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
      check_start(t, o.offer_cyc);
      t.first_xfer_cyc = o.xfer_cyc;
      if (o.data.hdr !== t.hdr) begin
        error($sformatf("%s: header %p, expected %p", t.sprint(), o.data.hdr, t.hdr));
      end
    end
    n_elems++;
    pos++;
    if (want_last) begin
      void'(pending.pop_front());
      pos = 0;
      release_tile(t, o.xfer_cyc);
    end
  endfunction

  function void compare_rep(tilebuf_rep_item o);
    tilebuf_tile t;
    bit want_last;
    t = pending_y[0];
    want_last = (ypos == t.nvec - 1);
    if (ypos == 0) begin
      check_start(t, o.offer_cyc);
      t.first_xfer_cyc = o.xfer_cyc;
    end
    if (o.data.hdr !== t.hdr) begin
      error($sformatf("%s vec %0d: header %p, expected %p", t.sprint(), ypos, o.data.hdr, t.hdr));
    end
    if (o.data.vec !== YT_W'(ypos) || o.data.last !== want_last) begin
      error($sformatf(
            "%s vec %0d: vec %0d last %b, expected vec %0d last %b",
            t.sprint(),
            ypos,
            o.data.vec,
            o.data.last,
            ypos,
            want_last
            ));
    end
    if (o.data.err !== t.err) begin
      error($sformatf("%s vec %0d: err %b, expected %b", t.sprint(), ypos, o.data.err, t.err));
    end
    for (int unsigned i = 0; i < NR_MAX; i++) begin
      if (i < t.nr) begin
        int unsigned e;
        e = t.y_elem(ypos, i);
        if (!t.elem_err[e] && o.data.y[i] !== t.val[e]) begin
          error($sformatf(
                "%s vec %0d: y[%0d] (slot element %0d) = %08h, expected %08h",
                t.sprint(),
                ypos,
                i,
                e,
                o.data.y[i],
                t.val[e]
                ));
        end
      end else if (o.data.y[i] !== '0) begin
        error($sformatf(
              "%s vec %0d: y[%0d] = %08h above NR, expected 0", t.sprint(), ypos, i, o.data.y[i]));
      end
    end
    n_vecs++;
    ypos++;
    if (want_last) begin
      void'(pending_y.pop_front());
      ypos = 0;
      n_tiles_y++;
      release_tile(t, o.xfer_cyc);
    end
  endfunction

  // Pulses seen before this cycle, against the released tiles. One pulse per cycle at most,
  // with the slot; a released slot is reported from the cycle after its last transfer, and the
  // pulse output never idles while a released slot waits (in that order, releases of one cycle
  // in any order): a tile's pulse comes at last transfer + 1, or later only when every cycle in
  // between carried another slot's pulse.
  function void check_free();
    while (mon.free_cyc.size() > 0 && mon.free_cyc[0] < vif.cyc) begin
      longint unsigned c;
      int unsigned s;
      int found;
      c = mon.free_cyc.pop_front();
      s = mon.free_slot.pop_front();
      n_free++;
      found = -1;
      foreach (want_tile[k]) begin
        if (want_tile[k].slot == s && want_tile[k].last_xfer_cyc < c) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        error($sformatf("slot free pulse at cycle %0d for slot %0d, which has no drained tile", c, s
              ));
      end else begin
        tilebuf_tile t;
        t = want_tile[found];
        want_tile.delete(found);
        if (c > t.last_xfer_cyc + 1) n_free_late++;
        for (longint unsigned x = t.last_xfer_cyc + 1; x < c; x++) begin
          bit hit;
          hit = 0;
          foreach (pulse_hist[k]) if (pulse_hist[k] == x) hit = 1;
          if (!hit) begin
            error($sformatf(
                  "%s: slot free pulse at cycle %0d, released at %0d, no pulse at %0d",
                  t.sprint(),
                  c,
                  t.last_xfer_cyc,
                  x
                  ));
            break;
          end
        end
      end
      pulse_hist.push_back(c);
      if (pulse_hist.size() > 4 * TB_SLOTS_MAX) void'(pulse_hist.pop_front());
    end
  endfunction

  task run();
    forever begin
      tilebuf_tile t;
      tilebuf_out_item o;
      tilebuf_rep_item r;
      @(posedge vif.clk);
      while (accepted.try_get(
          t
      )) begin
        t.cmd_idx = n_cmd;
        n_cmd++;
        order.push_back(t);
        if (t.kind == TILE_Y) pending_y.push_back(t);
        else pending.push_back(t);
      end
      while (got.try_get(
          o
      )) begin
        if (pending.size() == 0) error("element without an accepted TILE_H command");
        else compare(o);
      end
      while (got_rep.try_get(
          r
      )) begin
        if (pending_y.size() == 0) error("y vector without an accepted TILE_Y command");
        else compare_rep(r);
      end
      check_free();
      if (!vif.rst_n) flush();
    end
  endtask

  // Reset: the tiles not drained are lost, and so are the credit pulses not yet given.
  function void flush();
    check_order(order, 0);
    while (accepted.try_get(t_flush)) n_lost++;
    n_lost += pending.size() + pending_y.size();
    pending.delete();
    pending_y.delete();
    order.delete();
    n_cmd = 0;
    want_tile.delete();
    pulse_hist.delete();
    mon.free_cyc.delete();
    mon.free_slot.delete();
    pos  = 0;
    ypos = 0;
  endfunction

  // End-of-test checks: every pulse accounted for, every tile drained.
  function void final_check();
    check_order(order, 1);
    check_free();
    foreach (want_tile[k]) error($sformatf("%s: slot free pulse missing", want_tile[k].sprint()));
    if (pending.size() != 0 || pending_y.size() != 0) begin
      error($sformatf(
            "%0d TILE_H and %0d TILE_Y tiles not drained", pending.size(), pending_y.size()));
    end
  endfunction
endclass
