// top_ring_wrr: weighted round-robin of the tile dispatcher between rings (register chapter,
// "Weighted round-robin" and CTRL.WEIGHT; job manager, "Dispatch"). Every ring of the
// configuration (eight on the macro cell, two on the test chip) gets a distinct WEIGHT and one
// job of one-vector tiles (G = 1), long enough to stay backlogged for the whole test. The tile
// commands of the job manager are counted per ring at the tile-command port through the bound
// probe vtm_top_probe (a take is valid and ready of an engine; never the design's counters). Two
// windows of whole rounds (a round is the sum of the weights, in tiles) are checked: with the
// weights of the set-up, and with other distinct weights written at run time (CTRL with WEIGHT
// and ENABLE = 1 while RUNNING), after a settling time of two rounds. In each window:
// - each ring's tile count is within one tile per round of rounds x WEIGHT;
// - no ring takes more than WEIGHT tiles in a row;
// - between two tiles of a ring, the others take at most the sum of their weights, so the ring
//   of the smallest weight is never starved.
// Every ring still dispatches tiles after the second window (it was backlogged), and every job is
// compared bit for bit by the scoreboard at the end. Fixed seed.
class top_ring_wrr extends vtm_test_base;
  localparam int unsigned Rounds = 6;

  int unsigned tile_ring[$];  // ring of every tile take, in order
  int unsigned weight_a[RINGS_LIMIT];
  int unsigned weight_b[RINGS_LIMIT];

  function new(vtm_env env_i);
    super.new("top_ring_wrr", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  // Tile takes at the job manager's tile-command port (one per cycle at most: the command is
  // shared by the engines, one valid at a time).
  task tile_monitor();
    bit [QR_LIMIT-1:0] hs;
    forever begin
      @(negedge env.ctl.clk_i);
      hs = vtm_probe_pkg::top_vif.jm_tb_cmd_valid & vtm_probe_pkg::top_vif.jm_tb_cmd_ready;
      if (hs == '0) continue;
      vtm_tb_report::check($countones(hs) == 1, $sformatf(
                           "wrr: %0d engines took the tile command in one cycle", $countones(hs)));
      tile_ring.push_back(int'(vtm_probe_pkg::top_vif.jm_tb_cmd.hdr.ring));
    end
  endtask

  task wait_tiles(int unsigned n);
    longint unsigned t0;
    t0 = env.ctl.cycle;
    while (tile_ring.size() < n && env.ctl.cycle - t0 < 1_000_000) @(env.ctl.cb);
    vtm_tb_report::check(tile_ring.size() >= n, $sformatf(
                         "wrr: %0d tiles dispatched, waited for %0d", tile_ring.size(), n));
  endtask

  // Checks the tiles [first, first + rounds x sum(w)) against the weights w.
  function void check_window(string what, int unsigned first, int unsigned w[RINGS_LIMIT]);
    int unsigned nr;
    int unsigned wsum;
    int unsigned len;
    int unsigned cnt[RINGS_LIMIT];
    int unsigned run_max[RINGS_LIMIT];
    int unsigned gap_max[RINGS_LIMIT];
    int last_seen[RINGS_LIMIT];
    int unsigned run;
    int unsigned r;
    int unsigned prev;
    nr   = cfg.num_rings;
    wsum = 0;
    for (int unsigned i = 0; i < nr; i++) wsum += w[i];
    len = Rounds * wsum;
    for (int unsigned i = 0; i < RINGS_LIMIT; i++) begin
      cnt[i] = 0;
      run_max[i] = 0;
      gap_max[i] = 0;
      last_seen[i] = -1;
    end
    run  = 0;
    prev = RINGS_LIMIT;
    for (int unsigned t = first; t < first + len; t++) begin
      r = tile_ring[t];
      if (r >= nr) begin
        vtm_tb_report::error($sformatf("wrr %s: tile of ring %0d, which does not exist", what, r));
        continue;
      end
      cnt[r]++;
      run  = (r == prev) ? run + 1 : 1;
      prev = r;
      if (run > run_max[r]) run_max[r] = run;
      if (last_seen[r] >= 0 && t - int'(last_seen[r]) - 1 > gap_max[r])
        gap_max[r] = t - int'(last_seen[r]) - 1;
      last_seen[r] = t;
    end
    for (int unsigned i = 0; i < nr; i++) begin
      vtm_tb_report::info($sformatf(
                          {
                            "wrr %s: ring %0d WEIGHT %0d: %0d of %0d tiles (%0d expected), ",
                            "longest run %0d, longest gap %0d"
                          },
                          what,
                          i,
                          w[i],
                          cnt[i],
                          len,
                          Rounds * w[i],
                          run_max[i],
                          gap_max[i]
                          ));
      vtm_tb_report::check(cnt[i] + Rounds >= Rounds * w[i] && cnt[i] <= Rounds * w[i] + Rounds,
                           $sformatf(
                           {
                             "wrr %s: ring %0d (WEIGHT %0d) took %0d of %0d tiles in %0d rounds, ",
                             "expected %0d +- %0d"
                           },
                           what,
                           i,
                           w[i],
                           cnt[i],
                           len,
                           Rounds,
                           Rounds * w[i],
                           Rounds
                           ));
      vtm_tb_report::check(
          run_max[i] <= w[i], $sformatf(
          "wrr %s: ring %0d (WEIGHT %0d) took %0d tiles in a row", what, i, w[i], run_max[i]));
      vtm_tb_report::check(cnt[i] > 0 && gap_max[i] <= wsum - w[i], $sformatf(
                           {
                             "wrr %s: ring %0d (WEIGHT %0d) waited %0d tiles (%0d taken) ",
                             "between two tiles, at most %0d allowed"
                           },
                           what,
                           i,
                           w[i],
                           gap_max[i],
                           cnt[i],
                           wsum - w[i]
                           ));
    end
  endfunction

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    bit [31:0] st;
    int unsigned nr;
    int unsigned wsum_a;
    int unsigned wsum_b;
    int unsigned first_a;
    int unsigned first_b;
    int unsigned end_b;
    int unsigned after[RINGS_LIMIT];
    int unsigned n_jobs;
    int unsigned seen[RINGS_LIMIT];
    int unsigned start;
    nr = cfg.num_rings;
    // Distinct weights; the second set reverses the order of the first.
    for (int unsigned r = 0; r < nr; r++) begin
      weight_a[r] = cfg.testchip ? 2 + 3 * r : r + 1;
      weight_b[r] = cfg.testchip ? 6 - 5 * r : nr - r;
    end
    wsum_a = 0;
    wsum_b = 0;
    for (int unsigned r = 0; r < nr; r++) begin
      wsum_a += weight_a[r];
      wsum_b += weight_b[r];
    end
    fork
      tile_monitor();
    join_none
    // One long job of G = 1 per ring (one vector per tile, small sizes: the dispatcher, not the
    // lanes, is under test). A ring stops requesting between two of its jobs and loses the rest
    // of its turn there; with one job per ring no such gap falls into a window.
    n_jobs = 0;
    for (int unsigned r = 0; r < nr; r++) new_ring(int'(r), 4, weight_a[r]);
    for (int unsigned r = 0; r < nr; r++) begin
      jobs.delete();
      j = env.seq.new_job();
      j.want_nt = 2;
      j.want_nr = 2;
      j.want_modu = 0;
      j.want_k = 2;
      j.want_g = 1;
      j.want_count = cfg.testchip ? 200 : 160;
      j.want_compact = 1'b1;
      env.seq.rand_job(j);
      env.seq.place(j);
      jobs.push_back(j);
      n_jobs++;
      env.seq.submit(int'(r), jobs);
    end
    min_jobs = n_jobs;
    // Window A starts one round after every ring has dispatched a tile.
    foreach (seen[r]) seen[r] = 0;
    start = 0;
    while (1) begin
      int unsigned all;
      wait_tiles(start + 1);
      if (tile_ring.size() < start + 1) return;
      seen[tile_ring[start]] = 1;
      start++;
      all = 1;
      for (int unsigned r = 0; r < nr; r++) if (seen[r] == 0) all = 0;
      if (all != 0) break;
    end
    first_a = start + wsum_a;
    wait_tiles(first_a + Rounds * wsum_a);
    // New weights at run time, then two rounds to settle before window B.
    for (int unsigned r = 0; r < nr; r++) begin
      env.regs.ring_weight[r] = weight_b[r];
      env.regs.wr(env.regs.rreg(int'(r), RR_CTRL), {20'b0, 4'(weight_b[r]), 8'h01});
    end
    for (int unsigned r = 0; r < nr; r++) begin
      env.regs.rd(env.regs.rreg(int'(r), RR_STATE), st);
      vtm_tb_report::check(st == RING_RUNNING, $sformatf(
                           "wrr: ring %0d STATE %0d after the WEIGHT write, expected RUNNING", r, st
                           ));
    end
    first_b = tile_ring.size() + 2 * wsum_b;
    end_b   = first_b + Rounds * wsum_b;
    wait_tiles(end_b);
    check_window("set-up weights", first_a, weight_a);
    check_window("weights written at run time", first_b, weight_b);
    // Every ring was backlogged through window B: it still had tiles after it.
    finish_rings(RINGS_LIMIT'((1 << nr) - 1), 1'b1, 1_000_000);
    foreach (after[r]) after[r] = 0;
    for (int unsigned t = end_b; t < tile_ring.size(); t++) after[tile_ring[t]]++;
    for (int unsigned r = 0; r < nr; r++)
      vtm_tb_report::check(
          after[r] > 0, $sformatf(
          "wrr: ring %0d had no tile left after the second window (not backlogged; test error)", r
          ));
    vtm_tb_report::info($sformatf("wrr: %0d tiles in all", tile_ring.size()));
  endtask
endclass
