// lane_scoreboard: predicts every sent vector with vtm_model_detect (DPI) and compares each lane
// output with the oldest outstanding prediction (the lane delivers in input order, specification
// section "Interval and latency contract"): the tag (killed excepted), every LLR byte (bytes at
// and above NT*m must be 0), dp_used, relaxed_fills and the survivor list beside the output
// (every entry's PED and symbols of every level; entries at and above min(K, E), and symbols of
// layers at and above NT, must be 0). tag.killed must be set when it was set at dispatch or the
// context's kill-mask bit was high on every cycle the vector was in the lane (the lane samples
// the mask once, inside that time), must be clear when the bit was never high and may be either
// otherwise. With lat_check set (isolated vectors, no back-pressure) it also compares each
// vector's latency, input FIFO pop to output valid, with the specification's target. Every sent
// vector is also given, in send order, to its path scoreboard (lane_path_sb), which compares the
// paths leaving every level stage with the model's lists of every level; its mismatches are
// scoreboard errors too (counted apart).
class lane_scoreboard;
  virtual tb_lane_if vif;
  mailbox #(lane_item) sent;
  mailbox #(lane_obs) got;
  lane_kill_driver kill;
  lane_path_sb paths;
  lane_item pending[$];
  longint unsigned cycle;
  int unsigned errors;
  int unsigned n_checked;
  int unsigned n_killed;
  int unsigned worst_lat_excess;  // largest latency minus its target, when above 0
  int unsigned worst_lat;  // largest latency seen with lat_check set
  longint unsigned surv_ties;  // model survivor entries with the PED of the entry before
  longint unsigned cdp_ties;  // adjacent chosen DPs with equal PEDs (DP sorter output)
  int unsigned max_cdp;  // most chosen DPs of one vector
  bit lat_check;
  bit lat_print;
  bit dumped;

  function new(virtual tb_lane_if vif, mailbox#(lane_item) sent, mailbox#(lane_obs) got,
               lane_kill_driver kill);
    this.vif = vif;
    this.sent = sent;
    this.got = got;
    this.kill = kill;
    paths = new();
    cycle = 0;
    errors = 0;
    n_checked = 0;
    n_killed = 0;
    worst_lat_excess = 0;
    worst_lat = 0;
    surv_ties = 0;
    cdp_ties = 0;
    max_cdp = 0;
    lat_check = 0;
    lat_print = 0;
    dumped = 0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("SCOREBOARD ERROR: %s", msg);
  endfunction

  // Latency target of the specification: 2 NT (I + 6) + (I - 1) + 20, I = max(K, 4).
  static function int unsigned lat_target(int unsigned nt, int unsigned k);
    int unsigned ii;
    ii = (k < 4) ? 4 : k;
    return 2 * nt * (ii + 6) + (ii - 1) + 20;
  endfunction

  // Expected symbol of layer j, real (re = 1) or imaginary part, of survivor entry e: level
  // l = 2 (NT-1-j) + 1 holds the imaginary part, level l + 1 the real part.
  function int exp_sym(lane_item it, int e, int j, bit re);
    int l;
    if (j >= int'(it.nt)) return 0;
    l = 2 * (int'(it.nt) - 1 - j) + (re ? 2 : 1);
    return it.exp_surv[e*SURV_STRIDE+l-1];
  endfunction

  function void compare_surv(lane_item it, vtm_llr_surv_t s);
    int unsigned bad;
    bad = 0;
    for (int e = 0; e < int'(K_LIMIT); e++) begin
      if (int'(s[e].ped) != it.exp_surv[e*SURV_STRIDE+SURV_STRIDE-1]) begin
        bad++;
        if (bad <= 3)
          error($sformatf(
                "survivor %0d PED %0d, model %0d (%s)",
                e,
                s[e].ped,
                it.exp_surv[e*SURV_STRIDE+SURV_STRIDE-1],
                it.sprint()
                ));
      end
      for (int j = 0; j < NT_MAX; j++) begin
        int re;
        int im;
        int xre;
        int xim;
        re  = int'($signed(s[e].sym[j].re));
        im  = int'($signed(s[e].sym[j].im));
        xre = exp_sym(it, e, j, 1'b1);
        xim = exp_sym(it, e, j, 1'b0);
        if (re != xre || im != xim) begin
          bad++;
          if (bad <= 3)
            error($sformatf(
                  "survivor %0d layer %0d symbol (%0d,%0d), model (%0d,%0d) (%s)",
                  e,
                  j,
                  re,
                  im,
                  xre,
                  xim,
                  it.sprint()
                  ));
        end
      end
    end
  endfunction

  function void compare(lane_item it, lane_obs ob);
    vtm_lane_out_t o;
    vtm_vec_tag_t  t_exp;
    vtm_vec_tag_t  t_got;
    int unsigned   nb;
    int unsigned   lat;
    int unsigned   e0;
    o = ob.o;
    e0 = errors;
    t_exp = it.tag;
    t_got = o.tag;
    t_exp.killed = 1'b0;
    t_got.killed = 1'b0;
    if (t_got != t_exp) error($sformatf("tag %p, expected %p (%s)", o.tag, it.tag, it.sprint()));
    if (it.tag.killed && !o.tag.killed)
      error({"killed at dispatch, output not killed: ", it.sprint()});
    if (!it.tag.killed && !it.kill_seen && o.tag.killed)
      error({"killed without a kill: ", it.sprint()});
    if (it.kill_always && !o.tag.killed)
      error({"kill mask held, output not killed: ", it.sprint()});
    if (o.tag.killed) n_killed++;
    nb = it.nt * it.mbits();
    for (int b = 0; b < LLR_PER_VEC_MAX; b++) begin
      int want;
      int have;
      want = (b < int'(nb)) ? it.exp_llr[b] : 0;
      have = int'($signed(o.llr[b]));
      if (have != want) begin
        error($sformatf("LLR byte %0d = %0d, model %0d (%s)", b, have, want, it.sprint()));
      end
    end
    if (int'(o.dp_used) != it.exp_counts[0] || int'(o.relaxed_fills) != it.exp_counts[1]) begin
      error($sformatf(
            "counters %0d/%0d, model %0d/%0d (%s)",
            o.dp_used,
            o.relaxed_fills,
            it.exp_counts[0],
            it.exp_counts[1],
            it.sprint()
            ));
    end
    compare_surv(it, ob.surv);
    if (errors != e0 && !dumped) begin
      dumped = 1;
      $display("SCOREBOARD first failing vector: %s %s", it.sprint(), it.sprint_rz());
    end
    surv_ties += it.surv_ties();
    cdp_ties += ob.cdp_ties;
    it.n_cdp = ob.n_cdp;
    it.n_cdp_xfers = ob.n_cdp_xfers;
    if (ob.n_cdp > max_cdp) max_cdp = ob.n_cdp;
    it.out_cycle = ob.out_cycle;
    it.pop_cycle = ob.pop_cycle;
    if (!ob.pop_known) error({"output without a recorded FIFO pop: ", it.sprint()});
    lat = int'(ob.out_cycle - ob.pop_cycle);
    if (lat_check) begin
      if (lat_print) begin
        $display("latency NT=%0d mod=%0d K=%0d: %0d cycles FIFO pop to output valid (target %0d)",
                 it.nt, it.modu, it.k, lat, lat_target(it.nt, it.k));
      end
      if (lat > worst_lat) worst_lat = lat;
      if (lat > lat_target(it.nt, it.k)) begin
        error($sformatf(
              "latency %0d above target %0d (%s)", lat, lat_target(it.nt, it.k), it.sprint()));
        if (lat - lat_target(it.nt, it.k) > worst_lat_excess)
          worst_lat_excess = lat - lat_target(it.nt, it.k);
      end
    end
    n_checked++;
  endfunction

  task run();
    forever begin
      lane_item it;
      lane_obs  ob;
      @(posedge vif.clk);
      cycle++;
      while (sent.try_get(
          it
      )) begin
        it.sent_cycle = cycle;
        if (it.predict() != 0) error({"reference model rejected ", it.sprint()});
        paths.expect_vec(it);
        pending.push_back(it);
        kill.outstanding[it.tag.ctx]++;
      end
      paths.collect();
      foreach (pending[n]) begin
        if (vif.kill_mask[pending[n].tag.ctx]) pending[n].kill_seen = 1;
        else pending[n].kill_always = 0;
      end
      while (got.try_get(
          ob
      )) begin
        if (pending.size() == 0) begin
          error("output without an outstanding vector");
          continue;
        end
        it = pending.pop_front();
        compare(it, ob);
        kill.outstanding[it.tag.ctx]--;
      end
    end
  endtask
endclass
