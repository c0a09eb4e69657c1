// qr_scoreboard: predicts every tile with vtm_model_qr (DPI) when its first element is taken and
// compares the engine's outputs bit for bit:
//   vectors  in tile order, n per tile: hdr equal to the tile's header, vec = v, last on the
//            last vector, err equal to the tile's flag, all 16 entries of R (re and im) and all
//            4 entries of z_v equal to the model's codes;
//   records  in tile order, one per tile with hdr.group_last = 0 and none for the others: all
//            554 bits equal to the model's record; a record must be offered no later than the
//            cycle in which its tile's last vector is taken.
// A reset of the engine (rst_n low) discards every tile not yet complete: the vectors and records
// taken before it are compared, then the outstanding tiles and records are counted as lost.
// Mismatches are printed as a list (tile, sizes, kind, field, got, expected), with the H and y
// codes of the first failing tiles so that a case can be rerun through the model.
class qr_scoreboard;
  virtual tb_qr_if vif;
  mailbox #(qr_tile) sent;
  mailbox #(qr_out_vec) got_vec;
  mailbox #(qr_out_rec) got_rec;
  qr_tile pend_vec[$];
  qr_tile pend_rec[$];
  qr_tile done[$];
  int unsigned vpos;
  int unsigned errors;
  int unsigned n_vec;
  int unsigned n_rec;
  int unsigned n_tiles;
  int unsigned n_lost;  // tiles discarded by a reset
  int unsigned n_lost_rec;  // direction records discarded by a reset
  int unsigned n_mismatch_tiles;
  int unsigned n_dumped;
  int unsigned max_print;
  int unsigned field_errors[string];

  function new(virtual tb_qr_if vif, mailbox#(qr_tile) sent, mailbox#(qr_out_vec) got_vec,
               mailbox#(qr_out_rec) got_rec);
    this.vif = vif;
    this.sent = sent;
    this.got_vec = got_vec;
    this.got_rec = got_rec;
    vpos = 0;
    errors = 0;
    n_vec = 0;
    n_rec = 0;
    n_tiles = 0;
    n_lost = 0;
    n_lost_rec = 0;
    n_mismatch_tiles = 0;
    n_dumped = 0;
    max_print = 60;
  endfunction

  function void error(string field, string msg);
    errors++;
    if (field_errors.exists(field)) field_errors[field]++;
    else field_errors[field] = 1;
    if (errors <= max_print) $display("MISMATCH @%0d %s: %s", vif.cyc, field, msg);
  endfunction

  function void dump(qr_tile t);
    string s;
    if (n_dumped >= 4) return;
    n_dumped++;
    s = "";
    for (int n = 0; n < int'(2 * t.nr * t.nt); n++) s = {s, $sformatf(" %0d", t.h[n])};
    $display("  tile %0d H codes (re im, row-major):%s", t.id, s);
    s = "";
    for (int n = 0; n < int'(2 * t.nr * t.ny); n++) s = {s, $sformatf(" %0d", t.y[n])};
    $display("  tile %0d y codes (re im, vector-major):%s", t.id, s);
  endfunction

  function void mark_bad(qr_tile t);
    if (t.bad) return;
    t.bad = 1;
    n_mismatch_tiles++;
    dump(t);
  endfunction

  function void compare_vec(qr_out_vec o);
    qr_tile t;
    int unsigned n_before;
    t = pend_vec[0];
    n_before = errors;
    if (o.data.hdr !== t.hdr)
      error("hdr", $sformatf("%s vec %0d: %p, expected %p", t.sprint(), vpos, o.data.hdr, t.hdr));
    if (o.data.vec !== YT_W'(vpos))
      error("vec", $sformatf("%s: vec %0d, expected %0d", t.sprint(), o.data.vec, vpos));
    if (o.data.last !== (vpos == t.ny - 1))
      error("last", $sformatf("%s vec %0d: last %b", t.sprint(), vpos, o.data.last));
    if (o.data.err !== t.err)
      error("err", $sformatf("%s vec %0d: err %b", t.sprint(), vpos, o.data.err));
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      for (int unsigned k = 0; k < NT_MAX; k++) begin
        int gre;
        int gim;
        int ere;
        int eim;
        gre = int'(o.data.r[i][k].re);
        gim = int'(o.data.r[i][k].im);
        ere = t.exp_r[2*(4*i+k)];
        eim = t.exp_r[2*(4*i+k)+1];
        if ($isunknown(o.data.r[i][k]) || gre != ere || gim != eim) begin
          error("R", $sformatf(
                "%s vec %0d: R[%0d][%0d] = (%0d, %0d), model (%0d, %0d)",
                t.sprint(),
                vpos,
                i,
                k,
                gre,
                gim,
                ere,
                eim
                ));
        end
      end
      begin
        int gre;
        int gim;
        int ere;
        int eim;
        gre = int'(o.data.z[i].re);
        gim = int'(o.data.z[i].im);
        ere = t.exp_z[2*(4*vpos+i)];
        eim = t.exp_z[2*(4*vpos+i)+1];
        if ($isunknown(o.data.z[i]) || gre != ere || gim != eim) begin
          error("z", $sformatf(
                "%s vec %0d: z[%0d] = (%0d, %0d), model (%0d, %0d)",
                t.sprint(),
                vpos,
                i,
                gre,
                gim,
                ere,
                eim
                ));
        end
      end
    end
    if (errors != n_before) mark_bad(t);
    t.out_offer_cyc[vpos] = o.offer_cyc;
    t.out_xfer_cyc[vpos]  = o.xfer_cyc;
    n_vec++;
    vpos++;
    if (vpos == t.ny) begin
      void'(pend_vec.pop_front());
      done.push_back(t);
      vpos = 0;
      n_tiles++;
    end
  endfunction

  // Name of record bit b (specification, section "Direction record", bit positions).
  static function string rec_field(int unsigned b);
    if (b < 276) return $sformatf("re[%0d].dir[%0d][%0d]", b / 69, (b % 69) / 3, b % 3);
    if (b < 548) begin
      int unsigned k;
      int unsigned n;
      k = (b - 276) / 17;
      n = (b - 276) % 17;
      if (n == 16) return $sformatf("im[%0d][%0d].coarse", k / 4, k % 4);
      return $sformatf("im[%0d][%0d].dir[%0d]", k / 4, k % 4, n);
    end
    if (b < 551) return $sformatf("nt[%0d]", b - 548);
    return $sformatf("nr[%0d]", b - 551);
  endfunction

  function void compare_rec(qr_out_rec o);
    qr_tile t;
    int unsigned nbad;
    string s;
    t = pend_rec.pop_front();
    t.rec_offer_cyc = o.offer_cyc;
    t.has_rec_seen = 1;
    nbad = 0;
    s = "";
    for (int unsigned b = 0; b < DIRREC_BITS; b++) begin
      if (o.rec[b] !== t.rec_bit(b)) begin
        if (nbad < 12) s = {s, $sformatf(" %s=%b(model %b)", rec_field(b), o.rec[b], t.rec_bit(b))};
        nbad++;
      end
    end
    for (int unsigned b = DIRREC_BITS; b < 32 * DIRREC_WORDS; b++) begin
      if (t.rec_bit(b)) begin
        error("model", $sformatf("%s: model record bit %0d above the record is set", t.sprint(), b
              ));
        break;
      end
    end
    if (nbad != 0) begin
      error("record", $sformatf("%s: %0d bits differ:%s", t.sprint(), nbad, s));
      mark_bad(t);
    end
    n_rec++;
  endfunction

  task run();
    forever begin
      qr_tile t;
      qr_out_vec ov;
      qr_out_rec orec;
      @(posedge vif.clk);
      while (sent.try_get(
          t
      )) begin
        if (t.predict() != 0) error("model", {"reference model rejected ", t.sprint()});
        pend_vec.push_back(t);
        if (t.has_rec()) pend_rec.push_back(t);
      end
      while (got_vec.try_get(
          ov
      )) begin
        if (pend_vec.size() == 0) error("extra", "vector without an outstanding tile");
        else compare_vec(ov);
      end
      while (got_rec.try_get(
          orec
      )) begin
        if (pend_rec.size() == 0) error("extra", "direction record without a tile that has one");
        else compare_rec(orec);
      end
      if (!vif.rst_n) flush();
    end
  endtask

  // Reset: every tile whose vectors are not all back and every record not yet taken is lost.
  function void flush();
    n_lost += pend_vec.size();
    n_lost_rec += pend_rec.size();
    pend_vec.delete();
    pend_rec.delete();
    vpos = 0;
  endfunction

  // End-of-test checks: nothing outstanding, every record seen and offered in time.
  function void final_check();
    if (pend_vec.size() != 0)
      error("missing", $sformatf("%0d tiles without all their vectors", pend_vec.size()));
    if (pend_rec.size() != 0)
      error("missing", $sformatf("%0d direction records not received", pend_rec.size()));
    foreach (done[k]) begin
      qr_tile d;
      d = done[k];
      if (d.has_rec() && d.has_rec_seen && d.rec_offer_cyc > d.out_xfer_cyc[d.ny-1]) begin
        error("rec_order", $sformatf(
              "%s: record offered at %0d, after the last vector was taken at %0d",
              d.sprint(),
              d.rec_offer_cyc,
              d.out_xfer_cyc[d.ny-1]
              ));
      end
    end
  endfunction

  function void summary();
    string s;
    s = "";
    foreach (field_errors[f]) s = {s, $sformatf(" %s:%0d", f, field_errors[f])};
    if (errors != 0) begin
      $display("mismatch summary: %0d mismatches, %0d tiles with a wrong value; by field:%s",
               errors, n_mismatch_tiles, s);
    end
  endfunction
endclass
