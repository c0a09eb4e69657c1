// rep_scoreboard: compares every z vector of the rotation replay with the reference model, in
// the order the y vectors were taken (vectors leave in arrival order): hdr equal to the y
// vector's header (the TILE_Y tile's), vec, last and err equal to the y vector's, and all four
// entries of z (re and im) equal to the model's codes (0 at and above nt), and no z out before
// its group's record was transferred. It also checks that the unit waits at its input while a
// vector's entry holds another generation or no record (check_wait). A reset (rst_n low) discards
// every vector taken and not yet out (counted as lost). Mismatches are printed (group, sizes,
// vector, field, got, expected) with the H codes of the first failing groups.
class rep_scoreboard;
  virtual tb_replay_if vif;
  mailbox #(rep_vec) accepted;
  mailbox #(rep_out_item) got;
  rep_vec pend[$];
  rep_vec wait_chk[$];  // taken vectors whose record-order check is due
  int unsigned errors;
  int unsigned n_vec;
  int unsigned n_lost;
  int unsigned n_bad_groups;
  int unsigned n_dumped;
  int unsigned n_early_ok;  // vectors offered before their record and taken only after it
  int unsigned field_errors[string];
  rep_group bad_groups[$];
  rep_vec v_flush;
  rep_vec early_q[$];  // vectors taken before their record that may still wait for it
  int unsigned wait_slack;
  int unsigned n_taken_early;  // vectors taken before their record was transferred

  function new(virtual tb_replay_if vif, mailbox#(rep_vec) accepted, mailbox#(rep_out_item) got);
    this.vif = vif;
    this.accepted = accepted;
    this.got = got;
    errors = 0;
    n_vec = 0;
    n_lost = 0;
    n_bad_groups = 0;
    n_dumped = 0;
    n_early_ok = 0;
    n_taken_early = 0;
    wait_slack = 1;
  endfunction

  function void error(string field, string msg);
    errors++;
    if (field_errors.exists(field)) field_errors[field]++;
    else field_errors[field] = 1;
    if (errors <= 60) $display("MISMATCH @%0d %s: %s", vif.cyc, field, msg);
  endfunction

  function void mark_bad(rep_group g);
    foreach (bad_groups[k]) if (bad_groups[k] == g) return;
    bad_groups.push_back(g);
    n_bad_groups++;
    if (n_dumped < 4) begin
      n_dumped++;
      g.dump();
    end
  endfunction

  function void compare(rep_out_item o);
    rep_vec v;
    int unsigned n_before;
    v = pend.pop_front();
    n_before = errors;
    if (o.data.hdr !== v.data.hdr)
      error("hdr", $sformatf("%s: hdr %p, expected %p", v.sprint(), o.data.hdr, v.data.hdr));
    if (o.data.vec !== v.data.vec)
      error("vec", $sformatf("%s: vec %0d, expected %0d", v.sprint(), o.data.vec, v.data.vec));
    if (o.data.last !== v.data.last)
      error("last", $sformatf("%s: last %b, expected %b", v.sprint(), o.data.last, v.data.last));
    if (o.data.err !== v.data.err)
      error("err", $sformatf("%s: err %b, expected %b", v.sprint(), o.data.err, v.data.err));
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      int gre;
      int gim;
      gre = int'(o.data.z[i].re);
      gim = int'(o.data.z[i].im);
      if ($isunknown(o.data.z[i]) || gre != v.exp_z[2*i] || gim != v.exp_z[2*i+1]) begin
        error("z", $sformatf(
              "%s: z[%0d] = (%0d, %0d), model (%0d, %0d)",
              v.sprint(),
              i,
              gre,
              gim,
              v.exp_z[2*i],
              v.exp_z[2*i+1]
              ));
      end
    end
    if (!v.grp.rec_sent || v.grp.rec_xfer_cyc >= o.xfer_cyc) begin
      error("order", $sformatf(
            "%s: z out at cycle %0d, before its record was transferred", v.sprint(), o.xfer_cyc));
    end
    if (errors != n_before) mark_bad(v.grp);
    v.out_xfer_cyc = o.xfer_cyc;
    v.grp.n_out++;
    n_vec++;
  endfunction

  // The unit waits at its input for a missing record: it may hold the waiting vector in an
  // input register (taken, tb_rep_ready_o low behind it) but takes no further vector while
  // one taken earlier still waits, so at most wait_slack taken vectors lack their record at any
  // cycle; wait_slack = 0 demands that no vector is taken before its record.
  function void check_wait(rep_vec v);
    bit early;
    early = !v.grp.rec_sent || v.grp.rec_xfer_cyc > v.accept_cyc;
    // Vectors taken early whose record has arrived by now no longer wait.
    for (int k = int'(early_q.size()) - 1; k >= 0; k--) begin
      if (early_q[k].grp.rec_sent && early_q[k].grp.rec_xfer_cyc <= v.accept_cyc) begin
        early_q.delete(k);
      end
    end
    if (early) begin
      n_taken_early++;
      if (early_q.size() + 1 > wait_slack) begin
        error("wait", $sformatf(
              "%s: taken at %0d before its record (%s) while %0d taken vectors wait for theirs",
              v.sprint(),
              v.accept_cyc,
              v.grp.rec_sent ? $sformatf(
                  "at %0d", v.grp.rec_xfer_cyc
              ) : "not yet transferred",
              early_q.size()
              ));
        mark_bad(v.grp);
      end
      early_q.push_back(v);
    end else if (v.offered_early) begin
      n_early_ok++;
    end
  endfunction

  task run();
    forever begin
      rep_vec v;
      rep_out_item o;
      @(posedge vif.clk);
      while (accepted.try_get(
          v
      )) begin
        pend.push_back(v);
        wait_chk.push_back(v);
      end
      // Checked one cycle late, so that a record taken at the same edge has been recorded.
      while (wait_chk.size() > 0 && wait_chk[0].accept_cyc < vif.cyc)
      check_wait(wait_chk.pop_front());
      while (got.try_get(
          o
      )) begin
        if (pend.size() == 0) error("extra", "z vector without an outstanding y vector");
        else compare(o);
      end
      if (!vif.rst_n) flush();
    end
  endtask

  function void flush();
    while (accepted.try_get(v_flush)) n_lost++;
    while (wait_chk.size() > 0) check_wait(wait_chk.pop_front());
    early_q.delete();
    n_lost += pend.size();
    pend.delete();
  endfunction

  function void final_check();
    while (wait_chk.size() > 0) check_wait(wait_chk.pop_front());
    if (pend.size() != 0) error("missing", $sformatf("%0d y vectors without their z", pend.size()));
  endfunction

  function void summary();
    string s;
    s = "";
    foreach (field_errors[f]) s = {s, $sformatf(" %s:%0d", f, field_errors[f])};
    if (errors != 0) begin
      $display("mismatch summary: %0d mismatches, %0d groups with a wrong value; by field:%s",
               errors, n_bad_groups, s);
    end
  endfunction
endclass
