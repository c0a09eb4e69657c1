// lane_test: the lane unit tests, one per name (plusarg +TEST=<name> of tb_lane):
//   sizes     random NT, constellation, K and SNR on every vector (back-to-back size changes,
//             including the test plan's sequences), corner constructions mixed in, output
//             back-pressure and kills;
//   streams   every NT x constellation x K of the configuration, four vectors each at 0, 10, 20
//             and 30 dB, sizes changing back to back without a drain;
//   interval  every NT x constellation x K streamed alone (40 vectors): the output interval in
//             steady state over 31 vectors against I = max(K, 4), or the worst-case interval of
//             the DP-bound combinations, with 2 cycles of phase slack in all;
//             4 x 4 64-QAM K = 10 also with the vectors of most discarded-path use among many;
//   corners   zero and tiny diagonal entries, zero R and z, zero z, full-range codes;
//   ties      equal-PED constructions; the ties the sorters saw are counted and must not be 0;
//   pressure  random sizes with the output ready 25 % of the cycles, random input gaps, kills;
//   latency   single vectors of several sizes, each alone in the lane, latency FIFO pop to
//             output valid against the specification's target (printed for 4 x 4 64-QAM K = 10
//             and 4 x 4 256-QAM K = 16);
//   dp_hold   every DP-bound NT x constellation x K of the specification's table that the
//             configuration has, 200 random-SNR vectors each streamed alone: per size, how many
//             vectors hold a DP place (transfers of their chosen-DP list at the DP unit's output,
//             one per cycle) beyond I = max(K, 4) cycles, printed; checked: the transfers are
//             max(1, ceil(A/2)) for A chosen DPs and never above the worst-case interval;
//   sorter_full  vectors of the largest K and constellation (every level with K parents, so K
//             first children per vector at every sorter), NT 4 and 3, streamed while the output
//             is stalled for 200 to 400 cycles at a time and then ready for 20 to 60: the
//             stages behind a stalled one keep forming the next vector's first children while
//             the complete vector waits, so the level sorters' lists fill with an entry
//             offered (the lane's contract: a sorter takes no entry with its list full, it
//             holds the first-child block instead); checked through the outputs and paths;
//   all       every one of the above in turn (dp_hold and sorter_full not included).
// Every test compares every output with the model (LLRs, counters, survivor list, tag) and the
// paths leaving every level stage (K-Best lists in rank order and discarded-path lists, per
// vector and level) with the model's lists of every level (lane_path_sb), and passes when every
// vector came back and matched, every expected path list was seen and matched, at least one
// K-Best path was compared, no credit or hold error occurred and its own checks held.
class lane_test;
  lane_env env;
  virtual tb_lane_if vif;
  int unsigned k_max;
  int unsigned mod_max;
  int unsigned errors;
  int unsigned drain_cycles;

  function new(virtual tb_lane_if vif, int unsigned in_depth, int unsigned k_max,
               int unsigned mod_max);
    this.vif = vif;
    this.k_max = k_max;
    this.mod_max = mod_max;
    env = new(vif, in_depth);
    errors = 0;
    drain_cycles = 200000;
  endfunction

  function void error(string msg);
    errors++;
    $display("TEST ERROR: %s", msg);
  endfunction

  task drain(string phase);
    int unsigned n;
    n = 0;
    while (env.outstanding() != 0 && n < drain_cycles) begin
      @(posedge vif.clk);
      n++;
    end
    if (env.outstanding() != 0) begin
      error($sformatf("%s: %0d vectors not returned after %0d cycles", phase, env.outstanding(), n
            ));
    end
  endtask

  // Quiet settings: no back-pressure, no kills, no gaps.
  function void quiet();
    env.mon.ready_permille = 1000;
    env.kill.set_permille = 0;
    env.stim.kill_permille = 0;
    env.drv.gap_max = 0;
  endfunction

  function lane_item random_item(string kind);
    real snr;
    snr = real'(5 * ($urandom % 8));
    return env.stim.make(
        1 + $urandom % NT_MAX, $urandom % (mod_max + 1), 1 + $urandom % k_max, snr, kind
    );
  endfunction

  function bit fits(int unsigned modu, int unsigned k);
    return modu <= mod_max && k <= k_max;
  endfunction

  // Worst-case interval of the specification's DP-bound combinations ("Interval and latency
  // contract"), 0 for a combination that is not DP-bound.
  static function int unsigned dp_bound_interval(int unsigned nt, int unsigned modu,
                                                 int unsigned k);
    if (nt == 3 && modu == 2 && (k == 4 || k == 5)) return 6;
    if (nt == 3 && modu == 3 && k == 4) return 6;
    if (nt == 3 && modu == 3 && k == 5) return 8;
    if (nt == 3 && modu == 3 && k >= 6 && k <= 8) return 9;
    if (nt == 4 && modu == 1 && (k == 3 || k == 4 || k == 5)) return 6;
    if (nt == 4 && modu == 2 && k == 3) return 6;
    if (nt == 4 && modu == 2 && k >= 4 && k <= 8) return 9;
    if (nt == 4 && modu == 3 && k == 3) return 6;
    if (nt == 4 && modu == 3 && k == 4) return 9;
    if (nt == 4 && modu == 3 && k == 5) return 12;
    if (nt == 4 && modu == 3 && k >= 6 && k <= 8) return 13;
    if (nt == 4 && modu == 3 && k >= 9 && k <= 11) return 12;
    return 0;
  endfunction

  static function int unsigned interval_target(int unsigned nt, int unsigned modu, int unsigned k);
    int unsigned ii;
    int unsigned wc;
    ii = (k < 4) ? 4 : k;
    wc = dp_bound_interval(nt, modu, k);
    return (wc > ii) ? wc : ii;
  endfunction

  task test_sizes(int unsigned n);
    string kinds[8] = '{"snr", "snr", "snr", "snr", "zero_diag", "tiny_diag", "threshold", "big"};
    // The test plan's size-change sequences (NT, constellation, K), back to back.
    int unsigned seq_tc[4][3] = '{'{4, 2, 4}, '{1, 0, 1}, '{3, 1, 2}, '{2, 2, 3}};
    int unsigned seq_mc[4][3] = '{'{4, 2, 10}, '{1, 0, 1}, '{3, 3, 16}, '{2, 1, 4}};
    quiet();
    for (int rep = 0; rep < 3; rep++) begin
      foreach (seq_tc[s]) begin
        if (fits(seq_tc[s][1], seq_tc[s][2]))
          env.drv.to_send.put(env.stim.make(seq_tc[s][0], seq_tc[s][1], seq_tc[s][2], 15.0, "snr"));
      end
      foreach (seq_mc[s]) begin
        if (fits(seq_mc[s][1], seq_mc[s][2]))
          env.drv.to_send.put(env.stim.make(seq_mc[s][0], seq_mc[s][1], seq_mc[s][2], 15.0, "snr"));
      end
    end
    drain("sizes: sequences");
    env.mon.ready_permille = 700;
    env.kill.set_permille  = 3;
    env.stim.kill_permille = 20;
    for (int i = 0; i < int'(n); i++) env.drv.to_send.put(random_item(kinds[$urandom%8]));
    drain("sizes: random");
  endtask

  task test_streams();
    real snrs[4] = '{0.0, 10.0, 20.0, 30.0};
    quiet();
    for (int unsigned nt = 1; nt <= NT_MAX; nt++) begin
      for (int unsigned modu = 0; modu <= mod_max; modu++) begin
        for (int unsigned k = 1; k <= k_max; k++) begin
          foreach (snrs[q]) env.drv.to_send.put(env.stim.make(nt, modu, k, snrs[q], "snr"));
        end
      end
      drain("streams");
    end
  endtask

  // Streams the given vectors of one size (the input never runs dry) and returns the cycles
  // between the outputs of vector skip and of the last one: in steady state the lane's output
  // rate is its acceptance rate (its queues fill otherwise, the input pops run ahead).
  task stream(lane_item its[$], int unsigned skip, output int unsigned span);
    int unsigned n;
    n = its.size();
    foreach (its[i]) env.drv.to_send.put(its[i]);
    drain("interval");
    span = int'(its[n-1].out_cycle - its[skip].out_cycle);
  endtask

  // The span of nv output intervals may exceed nv times the target by at most INTERVAL_SLACK
  // cycles in all (the phase of the first and last output within their interval), not per
  // vector; the mean is printed as measured.
  localparam int unsigned INTERVAL_SLACK = 2;

  task check_interval(int unsigned nt, int unsigned modu, int unsigned k, int unsigned span,
                      int unsigned nv, string what);
    int unsigned target;
    string note;
    real iv;
    target = interval_target(nt, modu, k);
    iv = real'(span) / real'(nv);
    note = (dp_bound_interval(nt, modu, k) != 0) ? ", DP-bound worst case" : "";
    $display("interval NT=%0d mod=%0d K=%0d %s: %0.2f cycles (target %0d%s)", nt, modu, k, what,
             iv, target, note);
    if (span > nv * target + INTERVAL_SLACK) begin
      error($sformatf(
            "interval NT=%0d mod=%0d K=%0d %s: %0d cycles for %0d vectors, above %0d x %0d + %0d",
            nt,
            modu,
            k,
            what,
            span,
            nv,
            nv,
            target,
            INTERVAL_SLACK
            ));
    end
  endtask

  task test_interval(int unsigned n);
    quiet();
    for (int unsigned nt = 1; nt <= NT_MAX; nt++) begin
      for (int unsigned modu = 0; modu <= mod_max; modu++) begin
        for (int unsigned k = 1; k <= k_max; k++) begin
          lane_item its[$];
          int unsigned span;
          for (int i = 0; i < int'(n); i++) begin
            its.push_back(env.stim.make(nt, modu, k, real'(5 * ($urandom % 7)), "snr"));
          end
          stream(its, 8, span);
          check_interval(nt, modu, k, span, n - 9, "random SNR");
        end
      end
    end
    // 4 x 4 64-QAM K = 10 (or the largest K and constellation of the configuration) with the
    // vectors that use the most discarded paths among many low-SNR ones.
    begin
      int unsigned modu;
      int unsigned k;
      lane_item cand[$];
      lane_item its[$];
      int unsigned span;
      int unsigned most;
      modu = (mod_max < 2) ? mod_max : 2;
      k = (k_max < 10) ? k_max : 10;
      for (int i = 0; i < 400; i++) begin
        lane_item it;
        it = env.stim.make(NT_MAX, modu, k, real'($urandom % 6), "snr");
        void'(it.predict());
        cand.push_back(it);
      end
      // The 40 of most discarded-path use (dp_used, then relaxed_fills), most first.
      for (int i = 0; i < 40; i++) begin
        int best;
        best = 0;
        foreach (cand[c]) begin
          if (cand[c].exp_counts[0] * 64 + cand[c].exp_counts[1] >
              cand[best].exp_counts[0] * 64 + cand[best].exp_counts[1])
            best = c;
        end
        its.push_back(cand[best]);
        cand.delete(best);
      end
      env.sb.max_cdp = 0;
      stream(its, 8, span);
      most = 0;
      foreach (its[i]) if (its[i].n_cdp > most) most = its[i].n_cdp;
      $display(
          "interval stream of most DP use: dp_used %0d .. %0d, up to %0d chosen DPs per vector",
          its[39].exp_counts[0], its[0].exp_counts[0], most);
      check_interval(NT_MAX, modu, k, span, 31, "most DP use");
    end
  endtask

  task test_corners(int unsigned n);
    string kinds[5] = '{"zero_diag", "tiny_diag", "zero_all", "zero_z", "big"};
    env.mon.ready_permille = 900;
    env.kill.set_permille  = 0;
    env.stim.kill_permille = 0;
    for (int i = 0; i < int'(n); i++) env.drv.to_send.put(random_item(kinds[i%5]));
    drain("corners");
  endtask

  task test_ties(int unsigned n);
    string kinds[4] = '{"threshold", "lattice", "zero_all", "zero_z"};
    longint unsigned t0;
    longint unsigned i0;
    longint unsigned s0;
    longint unsigned c0;
    quiet();
    t0 = sorter_ties;
    i0 = sorter_inserts;
    s0 = env.sb.surv_ties;
    c0 = env.sb.cdp_ties;
    for (int i = 0; i < int'(n); i++) env.drv.to_send.put(random_item(kinds[i%4]));
    drain("ties");
    $display("ties: %0d equal-PED pairs in %0d sorter insertions, %0d survivor %s",
             sorter_ties - t0, sorter_inserts - i0, env.sb.surv_ties - s0,
             $sformatf("entries tie with the one before (model), %0d adjacent chosen DPs tie",
                       env.sb.cdp_ties - c0));
    if (sorter_ties == t0) error("ties: the equal-PED vectors produced no tie at any sorter");
    if (env.sb.surv_ties == s0) error("ties: no survivor list of the model has equal PEDs");
  endtask

  task test_pressure(int unsigned n);
    env.mon.ready_permille = 250;
    env.drv.gap_max = 3;
    env.kill.set_permille = 2;
    env.stim.kill_permille = 10;
    for (int i = 0; i < int'(n); i++) env.drv.to_send.put(random_item("snr"));
    drain("pressure");
    quiet();
  endtask

  task test_sorter_full(int unsigned n);
    bit stop;
    quiet();
    stop = 1'b0;
    fork
      begin
        while (!stop) begin
          env.mon.ready_permille = 0;
          repeat (200 + $urandom % 201) @(posedge vif.clk);
          env.mon.ready_permille = 1000;
          repeat (20 + $urandom % 41) @(posedge vif.clk);
        end
      end
    join_none
    for (int i = 0; i < int'(n); i++) begin
      env.drv.to_send.put(
          env.stim.make((i % 4 == 3) ? 3 : NT_MAX, mod_max, k_max, real'(5 * ($urandom % 7)), "snr"
          ));
    end
    drain("sorter_full");
    stop = 1'b1;
    quiet();
  endtask

  task test_latency();
    int unsigned sizes[7][3] = '{
        '{4, 2, 10},
        '{4, 3, 16},
        '{4, 2, 4},
        '{2, 1, 4},
        '{1, 0, 1},
        '{3, 2, 2},
        '{3, 3, 12}
    };
    quiet();
    env.sb.lat_check = 1;
    env.sb.lat_print = 1;
    foreach (sizes[s]) begin
      if (!fits(sizes[s][1], sizes[s][2])) continue;
      for (int i = 0; i < 3; i++) begin
        env.drv.to_send.put(env.stim.make(sizes[s][0], sizes[s][1], sizes[s][2], 20.0, "snr"));
        drain("latency");
      end
    end
    env.sb.lat_check = 0;
    env.sb.lat_print = 0;
    $display("latency: largest %0d cycles", env.sb.worst_lat);
  endtask

  // How often a vector of each DP-bound size holds a DP place beyond its interval under random
  // data (SNR 0 .. 30 dB in steps of 5). The place a vector holds longest is the one of its
  // complete list (the lists only grow from stage to stage): the DP unit's output, counted by the
  // monitor in transfers, one per cycle.
  task test_dp_hold(int unsigned n);
    quiet();
    for (int unsigned nt = 2; nt <= NT_MAX; nt++) begin
      for (int unsigned modu = 0; modu <= mod_max; modu++) begin
        for (int unsigned k = 1; k <= k_max; k++) begin
          lane_item its[$];
          int unsigned ii;
          int unsigned wc;
          int unsigned held;
          int unsigned longest;
          int unsigned most_x;
          wc = dp_bound_interval(nt, modu, k);
          if (wc == 0) continue;
          ii = (k < 4) ? 4 : k;
          for (int i = 0; i < int'(n); i++) begin
            its.push_back(env.stim.make(nt, modu, k, real'(5 * ($urandom % 7)), "snr"));
          end
          foreach (its[i]) env.drv.to_send.put(its[i]);
          drain("dp_hold");
          held = 0;
          longest = 0;
          most_x = 0;
          foreach (its[i]) begin
            int unsigned want;
            want = (its[i].n_cdp == 0) ? 1 : (its[i].n_cdp + 1) / 2;
            if (its[i].n_cdp_xfers != want) begin
              error($sformatf(
                    "dp_hold NT=%0d mod=%0d K=%0d: %0d chosen DPs in %0d transfers, %s",
                    nt,
                    modu,
                    k,
                    its[i].n_cdp,
                    its[i].n_cdp_xfers,
                    $sformatf(
                        "expected %0d", want
                    )
                    ));
            end
            if (its[i].n_cdp_xfers > wc) begin
              error($sformatf(
                    "dp_hold NT=%0d mod=%0d K=%0d: %0d transfers, worst case %0d",
                    nt,
                    modu,
                    k,
                    its[i].n_cdp_xfers,
                    wc
                    ));
            end
            if (its[i].n_cdp_xfers > ii) held++;
            if (its[i].n_cdp > longest) longest = its[i].n_cdp;
            if (its[i].n_cdp_xfers > most_x) most_x = its[i].n_cdp_xfers;
          end
          $display("dp_hold NT=%0d mod=%0d K=%0d: %0d of %0d vectors (%0.1f %%) %s %0d; %s", nt,
                   modu, k, held, n, 100.0 * real'(held) / real'(n), "hold a DP place beyond I =",
                   ii, $sformatf("longest list %0d entries, %0d cycles (worst case %0d)", longest,
                                 most_x, wc));
        end
      end
    end
  endtask

  task run(string name);
    env.run();
    @(posedge vif.clk);
    while (!vif.rst_n) @(posedge vif.clk);
    repeat (5) @(posedge vif.clk);
    case (name)
      "sizes": test_sizes(300);
      "streams": test_streams();
      "interval": test_interval(40);
      "corners": test_corners(200);
      "ties": test_ties(200);
      "pressure": test_pressure(150);
      "latency": test_latency();
      "dp_hold": test_dp_hold(200);
      "sorter_full": test_sorter_full(60);
      "all": begin
        test_sizes(300);
        test_streams();
        test_interval(40);
        test_corners(200);
        test_ties(200);
        test_pressure(150);
        test_latency();
      end
      default: error({"unknown test ", name});
    endcase
    if (env.drv.credit_error) error("the lane returned more credits than IN_DEPTH");
    if (env.mon.hold_errors != 0) error("output valid or data changed before ready");
    if (env.sb.n_checked != env.drv.n_sent || env.sb.n_checked == 0) begin
      error($sformatf("%0d vectors checked of %0d sent", env.sb.n_checked, env.drv.n_sent));
    end
    void'(env.sb.paths.finish());
    $display("lane test %s: %0d vectors checked, %0d killed, %0d scoreboard errors %s", name,
             env.sb.n_checked, env.sb.n_killed, env.sb.errors + env.sb.paths.errors,
             $sformatf("(outputs %0d, paths %0d)", env.sb.errors, env.sb.paths.errors));
  endtask

  function bit passed();
    return errors == 0 && env.sb.errors == 0 && env.sb.paths.errors == 0;
  endfunction
endclass
