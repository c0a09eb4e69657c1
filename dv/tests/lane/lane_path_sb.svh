// lane_path_sb: path scoreboard of the lane test. Compares the paths that leave every level
// stage (vtm_kb_level), as the bound tb_lane_kb_mon saw them on the stage's ports, with the
// lists of vtm_model_detect_levels, per vector and per level:
//   K-Best stream (dn_kb_*; from the last stage it feeds the last-level/LLR unit): for level
//     l = 1 .. 2NT-1 of every vector, n_l paths in rank order, each with the vector's vid, the
//     level, rank = its position, last on the n_l-th path only, dp_cnt = |DP_l| on the last
//     path (0 on the others and at level 1), the PED and the symbols of every layer (0 for a
//     level not reached yet and for a layer at or above NT), against K_l of the model;
//   DP stream (lvl_dp_dp_*): for level l = 2 .. 2NT-1 of every vector with |DP_l| > 0, the
//     paths of DP_l in key order with vid, level, idx = position, last, PED and symbols.
// A vector's paths at one stage are attributed to it by the order of vectors (they leave each
// stage in order) and checked against its lane-local vid; a list that ends early is reported
// and the next vector's paths still go to the next vector. Not observed here: the last-level
// expansion (2K-1 announcements inside the last-level/LLR unit; its first min(K, E) paths are
// the survivor list, which lane_scoreboard compares) and the chosen-DP list. In a netlist
// simulation (VTM_NETLIST_LANE_K_MAX defined, dv/mk/netlist.mk) the lane has no level stage to
// bind the monitor to: the check is not run there, and says so.
class lane_path_sb;
  // Vectors still expected at each stage: their K-Best lists, and their DP lists (only vectors
  // with |DP_l| > 0 there), oldest first, with the position reached in the oldest one.
  lane_item kb_exp[KB_STAGES][$];
  lane_item dp_exp[KB_STAGES][$];
  int unsigned kb_pos[KB_STAGES];
  int unsigned dp_pos[KB_STAGES];
  int unsigned n_expected;  // vectors given to expect(), for their vid
  int unsigned errors;
  longint unsigned n_kb;  // K-Best paths compared
  longint unsigned n_kb_lists;  // complete K-Best lists compared
  longint unsigned n_dp;  // discarded paths compared
  longint unsigned n_dp_lists;
  bit dumped;

  function new();
    foreach (kb_pos[st]) begin
      kb_pos[st] = 0;
      dp_pos[st] = 0;
    end
    n_expected = 0;
    errors = 0;
    n_kb = 0;
    n_kb_lists = 0;
    n_dp = 0;
    n_dp_lists = 0;
    dumped = 0;
  endfunction

  function void error(lane_item it, string msg);
    errors++;
    if (errors <= 20) $display("SCOREBOARD ERROR: paths: %s", msg);
    if (it != null && !dumped) begin
      dumped = 1;
      $display("SCOREBOARD first vector with a path mismatch: %s %s", it.sprint(), it.sprint_rz());
    end
  endfunction

  // A vector sent to the lane, in send order: its lists are predicted and it is expected at
  // every stage that processes it.
  function void expect_vec(lane_item it);
    it.vid = n_expected % (1 << VID_W);
    n_expected++;
`ifdef VTM_NETLIST_LANE_K_MAX
    // A netlist has no level stage to bind the monitor to: nothing is expected (finish()).
    return;
`endif
    if (it.predict_levels() != 0) begin
      error(it, {"vtm_model_detect_levels rejected ", it.sprint()});
      return;
    end
    for (int unsigned st = 0; st < KB_STAGES; st++) begin
      int l;
      l = it.level_at(st);
      if (l < 1) continue;
      kb_exp[st].push_back(it);
      if (l >= 2 && it.exp_dp_cnt[l-1] > 0) dp_exp[st].push_back(it);
    end
  endfunction

  function string where(lane_item it, int unsigned st, int l, int unsigned pos, bit dp);
    return $sformatf(
        "stage %0d level %0d %s %0d of vid %0d (%s)",
        st,
        l,
        dp ? "DP" : "rank",
        pos,
        it.vid,
        it.sprint()
    );
  endfunction

  // PED and symbols of an observed path against path pos of the model's list.
  function void compare_path(lane_item it, int unsigned st, int l, int unsigned pos, bit dp,
                             vtm_path_t p);
    int want;
    string at;
    at   = where(it, st, l, pos, dp);
    want = it.exp_path_word(dp, l, int'(pos), SURV_STRIDE - 1);
    if (int'(p.ped) != want) error(it, $sformatf("%s: PED %0d, model %0d", at, p.ped, want));
    for (int j = 0; j < NT_MAX; j++) begin
      int re;
      int im;
      int xre;
      int xim;
      re  = int'($signed(p.sym[j].re));
      im  = int'($signed(p.sym[j].im));
      xre = it.exp_path_sym(dp, l, int'(pos), j, 1'b1);
      xim = it.exp_path_sym(dp, l, int'(pos), j, 1'b0);
      if (re != xre || im != xim) begin
        error(it, $sformatf(
              "%s: layer %0d symbol (%0d,%0d), model (%0d,%0d)", at, j, re, im, xre, xim));
      end
    end
  endfunction

  // The expected vector of stage st's K-Best (dp = 0) or DP stream that an observed path with
  // this vid belongs to: the oldest one, unless the oldest differs in vid and one of the next
  // few (vids are unique among the vectors in flight) carries it; the vectors before that one
  // are then reported (their lists were not seen complete) and dropped, so that one missing or
  // extra list does not shift every later comparison.
  localparam int unsigned RESYNC_DEPTH = 8;

  function lane_item front(int unsigned st, bit dp, int unsigned vid);
    int unsigned n;
    int m;
    n = dp ? dp_exp[st].size() : kb_exp[st].size();
    if (n == 0) return null;
    m = -1;
    for (int unsigned i = 0; i < n && i < RESYNC_DEPTH; i++) begin
      lane_item q;
      q = dp ? dp_exp[st][i] : kb_exp[st][i];
      if (q.vid == vid) begin
        m = int'(i);
        break;
      end
    end
    for (int i = 0; i < m; i++) begin
      lane_item q;
      int unsigned pos;
      q   = dp ? dp_exp[st][0] : kb_exp[st][0];
      pos = dp ? dp_pos[st] : kb_pos[st];
      error(q, $sformatf(
            "stage %0d: %s list of vid %0d not seen complete (%0d paths, no last flag) (%s)",
            st,
            dp ? "DP" : "K-Best",
            q.vid,
            pos,
            q.sprint()
            ));
      if (dp) begin
        void'(dp_exp[st].pop_front());
        dp_pos[st] = 0;
      end else begin
        void'(kb_exp[st].pop_front());
        kb_pos[st] = 0;
      end
    end
    return dp ? dp_exp[st][0] : kb_exp[st][0];
  endfunction

  function void take_kb(int unsigned st, vtm_lane_kb_t o);
    lane_item it;
    int l;
    int unsigned n;
    int unsigned pos;
    bit want_last;
    int want_cnt;
    it = front(st, 1'b0, int'(o.vid));
    if (it == null) begin
      error(null, $sformatf(
            "stage %0d: K-Best path of vid %0d level %0d, no vector expected", st, o.vid, o.level));
      return;
    end
    l   = it.level_at(st);
    n   = it.exp_kb_cnt[l-1];
    pos = kb_pos[st];
    if (int'(o.vid) != int'(it.vid) || int'(o.level) != l) begin
      error(it, $sformatf(
            "stage %0d: path of vid %0d level %0d, expected vid %0d level %0d (%s)",
            st,
            o.vid,
            o.level,
            it.vid,
            l,
            it.sprint()
            ));
    end
    if (pos >= n) begin
      error(it, $sformatf("%s: beyond the model's %0d paths", where(it, st, l, pos, 1'b0), n));
    end else begin
      want_last = (pos + 1 == n);
      want_cnt  = want_last ? it.exp_dp_cnt[l-1] : 0;
      if (int'(o.rank) != int'(pos)) begin
        error(it, $sformatf("%s: rank field %0d", where(it, st, l, pos, 1'b0), o.rank));
      end
      if (o.last != want_last) begin
        error(it, $sformatf(
              "%s: last flag %0d, model list of %0d", where(it, st, l, pos, 1'b0), o.last, n));
      end
      if (int'(o.dp_cnt) != want_cnt) begin
        error(it, $sformatf(
              "%s: dp_cnt %0d, model %0d", where(it, st, l, pos, 1'b0), o.dp_cnt, want_cnt));
      end
      compare_path(it, st, l, pos, 1'b0, o.path);
      n_kb++;
    end
    kb_pos[st]++;
    if (o.last) begin
      if (kb_pos[st] != n) begin
        error(it, $sformatf(
              "stage %0d level %0d: %0d K-Best paths of vid %0d, model %0d (%s)",
              st,
              l,
              kb_pos[st],
              it.vid,
              n,
              it.sprint()
              ));
      end
      n_kb_lists++;
      void'(kb_exp[st].pop_front());
      kb_pos[st] = 0;
    end
  endfunction

  function void take_dp(int unsigned st, vtm_lane_dp_t o);
    lane_item it;
    int l;
    int unsigned n;
    int unsigned pos;
    it = front(st, 1'b1, int'(o.vid));
    // A path of a vector for which the model has no DP_l here (or not this one next).
    if (it == null) begin
      error(null, $sformatf(
            "stage %0d: discarded path %0d of vid %0d level %0d, no DP list %s",
            st,
            o.idx,
            o.vid,
            o.level,
            "expected"
            ));
      return;
    end
    if (int'(o.vid) != int'(it.vid)) begin
      error(it, $sformatf(
            "stage %0d: discarded path %0d of vid %0d level %0d, expected %s",
            st,
            o.idx,
            o.vid,
            o.level,
            $sformatf(
                "the DP list of vid %0d (%s)", it.vid, it.sprint()
            )
            ));
      return;
    end
    l   = it.level_at(st);
    n   = it.exp_dp_cnt[l-1];
    pos = dp_pos[st];
    if (int'(o.level) != l) begin
      error(it, $sformatf("%s: level field %0d", where(it, st, l, pos, 1'b1), o.level));
    end
    if (pos >= n) begin
      error(it, $sformatf("%s: beyond the model's %0d paths", where(it, st, l, pos, 1'b1), n));
    end else begin
      if (int'(o.idx) != int'(pos)) begin
        error(it, $sformatf("%s: idx field %0d", where(it, st, l, pos, 1'b1), o.idx));
      end
      if (o.last != (pos + 1 == n)) begin
        error(it, $sformatf(
              "%s: last flag %0d, model list of %0d", where(it, st, l, pos, 1'b1), o.last, n));
      end
      compare_path(it, st, l, pos, 1'b1, o.path);
      n_dp++;
    end
    dp_pos[st]++;
    if (o.last) begin
      if (dp_pos[st] != n) begin
        error(it, $sformatf(
              "stage %0d level %0d: %0d discarded paths of vid %0d, model %0d (%s)",
              st,
              l,
              dp_pos[st],
              it.vid,
              n,
              it.sprint()
              ));
      end
      n_dp_lists++;
      void'(dp_exp[st].pop_front());
      dp_pos[st] = 0;
    end
  endfunction

  // Takes every path the monitors have seen so far.
  function void collect();
    for (int unsigned st = 0; st < KB_STAGES; st++) begin
      while (kb_obs[st].size() != 0) take_kb(st, kb_obs[st].pop_front());
      while (dp_obs[st].size() != 0) take_dp(st, dp_obs[st].pop_front());
    end
  endfunction

  // At the end of a test: every stage monitored, every expected list complete, something
  // compared. Returns the number of errors found here (also counted in errors).
  function int unsigned finish();
    int unsigned e0;
    e0 = errors;
`ifdef VTM_NETLIST_LANE_K_MAX
    if (kb_mons != 0) error(null, $sformatf("%0d path monitors bound in a netlist", kb_mons));
    $display("path check: not run on a netlist (no level stage ports to observe)");
    return errors - e0;
`endif
    collect();
    if (kb_mons != KB_STAGES) begin
      error(null, $sformatf("%0d path monitors bound, %0d level stages", kb_mons, KB_STAGES));
    end
    for (int unsigned st = 0; st < KB_STAGES; st++) begin
      if (kb_exp[st].size() != 0) begin
        error(kb_exp[st][0], $sformatf(
              "stage %0d: K-Best lists of %0d vectors not seen, first %s",
              st,
              kb_exp[st].size(),
              kb_exp[st][0].sprint()
              ));
      end
      if (dp_exp[st].size() != 0) begin
        error(dp_exp[st][0], $sformatf(
              "stage %0d: DP lists of %0d vectors not seen, first %s",
              st,
              dp_exp[st].size(),
              dp_exp[st][0].sprint()
              ));
      end
    end
    if (n_kb == 0) error(null, "no K-Best path compared");
    $display("path check: %0d K-Best paths in %0d lists and %0d discarded paths in %0d lists %s",
             n_kb, n_kb_lists, n_dp, n_dp_lists,
             $sformatf("compared with the model at the level stages' outputs, %0d mismatches",
                       errors));
    return errors - e0;
  endfunction
endclass
