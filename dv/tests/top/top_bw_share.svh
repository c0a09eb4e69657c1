// top_bw_share: per-ring bandwidth regulation with every ring backlogged (register chapter,
// "Bandwidth regulation"), on every configuration. Every ring gets one long job of 2 x 2 QPSK and a
// WEIGHT; against a memory without back-pressure. The regulated rings' jobs have G = 12 (a TILE_H
// tile and two TILE_Y tiles per H: both kinds charged), the unregulated rings' jobs G = 4 (one
// TILE_H tile per group, no record entry): the weighted round-robin ("Weighted round-robin" of the
// descriptor chapter, and the job manager's contract) gives a ring WEIGHT tiles per turn only while
// its offered tile can go, and a ring whose tile cannot go (a TILE_H tile waiting for a record
// entry, a TILE_Y tile for a slot of its group's engine) while another ring's can leaves its turn;
// no share is specified then. Tiles of single-tile groups need only a free slot of either engine,
// the same for every unregulated ring, so none of them leaves a turn early and their shares are
// those of the weights. Ring 0 is regulated (BURST 64); on the macro cell ring 1 is regulated at
// RATE 0 from the start; the other rings are not regulated. Beats are counted per ring at the AXI
// address handshakes (top_bw_base: the ring's descriptor, H, y and LLR areas), tiles at the tile-
// command port. Windows of 20,000 cycles:
// - A: ring 0 at 1 % of the bus, after a settling time of 3,000 cycles;
// - B: ring 0's rate written at run time to 2.5 %, the window starting at the write;
// - C: ring 0's rate written to 0, the window starting 1,000 cycles after the write (6,000 cycles
//   long).
// Checked: in A and B ring 0's beats are within 2 % of RATE x 20,000 / 65536 plus BURST; in C, and
// on the macro cell ring 1 in every window, a ring at rate 0 has no beat and no tile; in every
// window the unregulated rings' tiles are shared by their weights (each within 5 % of its share of
// their sum plus the sum of their weights), and every turn of an unregulated ring (a run of its
// tile commands) that ended in the window has WEIGHT tiles or more (a regulated ring that leaves
// its turn, or one throttled, shortens no other ring's turn); with ring 0 at rate 0 (C) the
// unregulated rings take at least 95 % of the tiles per cycle they took in A (no ring waits for a
// throttled one). Then regulation is turned off on every ring; each ring still has tiles left (it
// was backlogged), every job completes and is compared bit for bit with the model. The THROTTLED
// counters (running from the start, frozen after window C) read 0 for every unregulated ring, more
// than 0 for ring 0, and on the macro cell at least the cycles since the settling time for ring 1.
// Fixed seed.
class top_bw_share extends top_bw_base;
  localparam longint unsigned Win = 20_000;
  localparam longint unsigned WinC = 6_000;
  localparam int unsigned Burst = 64;

  int unsigned weight[RINGS_LIMIT];
  bit regulated[RINGS_LIMIT];
  longint unsigned b0[RINGS_LIMIT];
  longint unsigned t0[RINGS_LIMIT];
  longint unsigned n0[RINGS_LIMIT];
  longint unsigned s0[RINGS_LIMIT];
  real unreg_tpc_a;  // unregulated rings' tiles per cycle in window A
  longint unsigned t_settled;

  function new(vtm_env env_i);
    super.new("top_bw_share", env_i);
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  function void snap();
    for (int r = 0; r < RINGS_LIMIT; r++) begin
      b0[r] = beats[r];
      t0[r] = tiles[r];
      n0[r] = runs[r];
      s0[r] = short_runs[r];
    end
  endfunction

  // Window checks; rate0 is ring 0's RATE in the window (-1: ring 0 not checked for its rate).
  function void check_window(string what, longint unsigned len, int rate0);
    longint unsigned db[RINGS_LIMIT];
    longint unsigned dt[RINGS_LIMIT];
    longint unsigned ut;
    int unsigned uw;
    int unsigned nu;
    real expb;
    real tol;
    real share;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      db[r] = beats[r] - b0[r];
      dt[r] = tiles[r] - t0[r];
      vtm_tb_report::info($sformatf(
                          {
                            "bw %s: ring %0d%s WEIGHT %0d: %0d beats, %0d tiles in %0d cycles, ",
                            "%0d turns, %0d of them shorter than WEIGHT"
                          },
                          what,
                          r,
                          regulated[r] ? " (regulated)" : "",
                          weight[r],
                          db[r],
                          dt[r],
                          len,
                          runs[r] - n0[r],
                          short_runs[r] - s0[r]
                          ));
    end
    if (rate0 > 0) begin
      expb = real'(rate0) * real'(len) / 65536.0;
      tol  = 0.02 * expb + real'(Burst);
      vtm_tb_report::check(real'(db[0]) >= expb - tol && real'(db[0]) <= expb + tol, $sformatf(
                           "bw %s: ring 0 at RATE %0d moved %0d beats, expected %0.1f +- %0.1f",
                           what,
                           rate0,
                           db[0],
                           expb,
                           tol
                           ));
    end else if (rate0 == 0) begin
      vtm_tb_report::check(db[0] == 0 && dt[0] == 0, $sformatf(
                           "bw %s: ring 0 at RATE 0 moved %0d beats, %0d tiles", what, db[0], dt[0]
                           ));
    end
    if (!cfg.testchip) begin
      vtm_tb_report::check(db[1] == 0 && dt[1] == 0, $sformatf(
                           "bw %s: ring 1 at RATE 0 moved %0d beats, %0d tiles", what, db[1], dt[1]
                           ));
    end
    ut = 0;
    uw = 0;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (regulated[r]) continue;
      ut += dt[r];
      uw += weight[r];
    end
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (regulated[r]) continue;
      share = real'(ut) * real'(weight[r]) / real'(uw);
      vtm_tb_report::check(
          real'(dt[r]) >= 0.95 * share - real'(uw) && real'(dt[r]) <= 1.05 * share + real'(uw),
          $sformatf(
          "bw %s: unregulated ring %0d (WEIGHT %0d) took %0d of %0d tiles, share %0.1f",
          what,
          r,
          weight[r],
          dt[r],
          ut,
          share
          ));
    end
    // Turns (with one unregulated ring its turns may merge into one run over the window).
    nu = 0;
    for (int r = 0; r < int'(cfg.num_rings); r++) if (!regulated[r]) nu++;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (regulated[r]) continue;
      vtm_tb_report::check(short_runs[r] == s0[r] && (nu < 2 || runs[r] > n0[r]), $sformatf(
                           {
                             "bw %s: unregulated ring %0d (WEIGHT %0d): %0d of its %0d turns ",
                             "shorter than WEIGHT"
                           },
                           what,
                           r,
                           weight[r],
                           short_runs[r] - s0[r],
                           runs[r] - n0[r]
                           ));
    end
    vtm_tb_report::check(ut > 0, $sformatf("bw %s: the unregulated rings took no tile", what));
    if (what == "A") unreg_tpc_a = real'(ut) / real'(len);
    if (rate0 == 0) begin
      vtm_tb_report::check(real'(ut) / real'(len) >= 0.95 * unreg_tpc_a, $sformatf(
                           {
                             "bw %s: unregulated rings took %0.4f tiles per cycle beside a ring ",
                             "at rate 0, %0.4f in A"
                           },
                           what,
                           real'(ut) / real'(len),
                           unreg_tpc_a
                           ));
    end
  endfunction

  // THROTTLED counters (frozen first): 0 for every unregulated ring, above 0 for ring 0, and
  // on the macro cell ring 1 (rate 0 with work since its first 64 beats) throttled in every
  // cycle from the end of the settling time on.
  task check_throttled_counters();
    bit [31:0] v;
    int unsigned idx;
    longint unsigned since;
    env.regs.wr(REG_CNT_CTRL, 32'h0);
    since = env.ctl.cycle - t_settled;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      idx = CNT_RING_BASE + CNT_RING_STRIDE * r + CNT_R_THROTTLED;
      env.regs.rd(REG_CNT0 + 12'(4 * idx), v);
      vtm_tb_report::info($sformatf("bw: ring %0d THROTTLED %0d cycles", r, v));
      if (!regulated[r])
        vtm_tb_report::check(v == 0, $sformatf("bw: unregulated ring %0d THROTTLED %0d", r, v));
      else if (r == 0) vtm_tb_report::check(v > 0, "bw: ring 0 THROTTLED 0");
      else
        vtm_tb_report::check(
            longint'(v) >= longint'(since) && longint'(v) < longint'(env.ctl.cycle), $sformatf(
            "bw: ring %0d at RATE 0 THROTTLED %0d, at least %0d expected", r, v, since));
    end
  endtask

  virtual task body();
    vtm_job q[$];
    int unsigned nr;
    int unsigned count;
    longint unsigned tw;
    longint unsigned left[RINGS_LIMIT];
    nr = cfg.num_rings;
    for (int unsigned r = 0; r < nr; r++) begin
      // Ring 0's weight is the largest, so that its share without regulation is well above
      // the rates it is held to.
      weight[r] = cfg.testchip ? 2 : (r == 0) ? 3 : 1 + r % 3;
      regulated[r] = (r == 0) || (!cfg.testchip && r == 1);
    end
    start_monitor();
    env.regs.wr(REG_CNT_CTRL, 32'h1);
    for (int unsigned r = 0; r < nr; r++) bw_ring(int'(r), 4, weight[r]);
    // Regulation before the doorbells: ring 0 at 1 %, ring 1 (macro cell) at 0.
    bw_set(0, 1'b1, rate_permille(10), Burst);
    if (!cfg.testchip) bw_set(1, 1'b1, 0, Burst);
    for (int unsigned r = 0; r < nr; r++) begin
      // Enough vectors that every ring stays backlogged until regulation ends (checked below).
      if (r == 0) count = cfg.testchip ? 1200 : 1800;
      else if (regulated[r]) count = 600;
      else count = cfg.testchip ? 16000 : 4000 * weight[r];
      q.delete();
      q.push_back(bw_job(int'(r), count, regulated[r] ? 12 : 4));
      env.seq.submit(int'(r), q);
    end
    min_jobs = nr;
    wait_cycles(3000);
    t_settled = env.ctl.cycle;
    snap();
    wait_cycles(Win);
    check_window("A", Win, int'(rate_permille(10)));
    bw_set(0, 1'b1, rate_permille(25), Burst);
    snap();
    wait_cycles(Win);
    check_window("B", Win, int'(rate_permille(25)));
    bw_set(0, 1'b1, 0, Burst);
    wait_cycles(1000);
    snap();
    wait_cycles(WinC);
    check_window("C", WinC, 0);
    vtm_tb_report::check(stray_beats == 0, $sformatf(
                         "bw: %0d beats outside every ring's memory", stray_beats));
    check_throttled_counters();
    // Regulation off; every ring was still backlogged.
    snap();
    for (int unsigned r = 0; r < nr; r++) if (regulated[r]) bw_set(int'(r), 1'b0, 0, Burst);
    finish_rings(RINGS_LIMIT'((1 << nr) - 1), 1'b1, 2_000_000);
    for (int unsigned r = 0; r < nr; r++) begin
      left[r] = tiles[r] - t0[r];
      vtm_tb_report::check(
          left[r] > 0, $sformatf(
          "bw: ring %0d had no tile left after the windows (not backlogged; test error)", r));
    end
    tw = 0;
    for (int unsigned r = 0; r < nr; r++) tw += tiles[r];
    vtm_tb_report::info($sformatf("bw: %0d tiles in all, %0d cycles", tw, env.ctl.cycle));
  endtask
endclass
