// top_disp_rec_wait: a light ring among heavy rings whose groups need record entries (job
// manager contract: a ring with tiles and tokens is granted within the round-robin's bound of
// (NUM_RINGS - 1) x 15 tiles of other rings unless it waits for a record entry; descriptor
// chapter, "Weighted round-robin"). The light ring's opening TILE_H tiles wait for a record entry
// while the heavy rings' opening tiles take the entries as they free; between those waits its
// tile waits only for a slot, and the dispatcher checker vtm_job_mgr_disp_chk must count only
// the slot waits since the last record wait. Every ring is set up with SIZE 4; one doorbell per
// ring and phase. Compact layout, status write-back, completion by polling.
// - Test chip: ring 0 WEIGHT 15 with 3 x 3 64-QAM K 3 G 2 V 83 and 4 x 2 QPSK K 4 G 8 V 115;
//   ring 1 WEIGHT 6 with 4 x 4 16-QAM K 2 G 11 V 80 and 4 x 1 16-QAM K 1 G 3 V 147; the memory
//   answers reads after 40 cycles and holds write responses 800 to 1,500 cycles.
// - Macro cell: ring 0 WEIGHT 1, rings 1 to 7 WEIGHT 15, each ring two jobs of 1 x 1 QPSK K 1
//   G 5 (a record entry per group), 200 and 250 vectors; one phase with a memory latency of 40
//   cycles, then one with 1 cycle (+REC_WAIT_LAT=<n> runs only the phase of latency n).
// Per phase: every job is compared bit for bit with the model (LLRs and status word, DONE_COUNT
// and ring registers at the end); tiles are counted per ring at the tile-command port (bound
// probe vtm_top_probe) in the window in which every ring has tiles (from the last ring's first
// tile to the first ring's last tile), and each ring takes at least a quarter of its weighted
// share of the window's tiles (tiles x WEIGHT / sum of the weights); the light ring's next tile
// is an opening TILE_H tile that needs a record entry while every entry of every engine is in
// use (record-entry monitor) in some cycle, the case under test. Fixed seed.
class top_disp_rec_wait extends vtm_test_base;
  typedef struct {
    int unsigned g;
    int unsigned count;
  } jshape_t;

  int unsigned weight[RINGS_LIMIT];
  int light;  // the ring of the smallest weight
  jshape_t shape[RINGS_LIMIT][$];  // jobs of the phase, per ring, in ring order
  // Tile takes of the phase, in order
  int unsigned take_ring[$];
  // Per ring: last tile command, job of the phase it belongs to, cycles of record waits
  vtm_tile_hdr_t last_hdr[RINGS_LIMIT];
  bit last_valid[RINGS_LIMIT];
  int unsigned cur_job[RINGS_LIMIT];
  longint unsigned rec_wait[RINGS_LIMIT];
  bit mon_on;
  int unsigned n_jobs;

  function new(vtm_env env_i);
    super.new("top_disp_rec_wait", env_i);
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    if (cfg.testchip) begin
      cfg.wr_latency = 800;
      cfg.wr_jitter  = 700;
    end else begin
      cfg.wr_latency = 40;
    end
    cfg.watchdog_cycles = 1_500_000;
  endfunction

  // Ring r's next tile opens a group of its current job that needs a record entry (the last tile
  // taken closed a group that was not the job's last, and the next group has more than
  // Y_PER_TILE vectors).
  function bit next_needs_entry(int r);
    vtm_tile_hdr_t h;
    int unsigned   s;
    int unsigned   n;
    if (!last_valid[r] || cur_job[r] >= shape[r].size()) return 1'b0;
    h = last_hdr[r];
    if (h.job_last || !h.group_last) return 1'b0;
    s = int'(h.vec_first) + int'(h.nvec);
    if (s >= shape[r][cur_job[r]].count) return 1'b0;
    n = shape[r][cur_job[r]].count - s;
    if (n > shape[r][cur_job[r]].g) n = shape[r][cur_job[r]].g;
    return n > Y_PER_TILE;
  endfunction

  task monitor();
    bit [QR_LIMIT-1:0] hs;
    bit full;
    int r;
    forever begin
      @(negedge env.ctl.clk_i);
      if (!mon_on) continue;
      full = 1'b1;
      for (int e = 0; e < int'(cfg.num_qr); e++)
      if (env.recmon.n_busy[e] != env.recmon.depth) full = 1'b0;
      if (full)
        for (int q = 0; q < int'(cfg.num_rings); q++) if (next_needs_entry(q)) rec_wait[q]++;
      hs = probe.jm_tb_cmd_valid & probe.jm_tb_cmd_ready;
      if (hs == '0) continue;
      vtm_tb_report::check(
          $countones(hs) == 1, $sformatf(
          "rec-wait: %0d engines took the tile command in one cycle", $countones(hs)));
      r = int'(probe.jm_tb_cmd.hdr.ring);
      if (r >= int'(cfg.num_rings)) begin
        vtm_tb_report::error($sformatf("rec-wait: tile of ring %0d, which does not exist", r));
        continue;
      end
      take_ring.push_back(r);
      if (last_valid[r] && last_hdr[r].job_last) cur_job[r]++;
      last_hdr[r]   = probe.jm_tb_cmd.hdr;
      last_valid[r] = 1'b1;
    end
  endtask

  // A job of the given shape, compact layout, status write-back, no interrupt; placed.
  function vtm_job rw_job(int r, int unsigned nr, int unsigned nt, int modu, int unsigned k,
                          int unsigned g, int unsigned count);
    vtm_job  j;
    jshape_t s;
    j = env.seq.new_job();
    j.want_nr = nr;
    j.want_nt = nt;
    j.want_modu = modu;
    j.want_k = k;
    j.want_g = g;
    j.want_count = count;
    j.want_compact = 1'b1;
    j.want_flags = 2;
    env.seq.rand_job(j);
    env.seq.place(j);
    s.g = g;
    s.count = count;
    shape[r].push_back(s);
    n_jobs++;
    return j;
  endfunction

  // Shares of the window in which every ring has tiles (take indices from the last ring's first
  // tile to the first ring's last tile).
  function void check_shares(string what);
    int unsigned nr;
    int first[RINGS_LIMIT];
    int last[RINGS_LIMIT];
    int lo;
    int hi;
    int unsigned wsum;
    int unsigned cnt[RINGS_LIMIT];
    int unsigned tot;
    real share;
    nr = cfg.num_rings;
    for (int r = 0; r < int'(nr); r++) begin
      first[r] = -1;
      last[r]  = -1;
      cnt[r]   = 0;
    end
    foreach (take_ring[i]) begin
      if (first[take_ring[i]] < 0) first[take_ring[i]] = i;
      last[take_ring[i]] = i;
    end
    lo   = 0;
    hi   = take_ring.size();
    wsum = 0;
    for (int r = 0; r < int'(nr); r++) begin
      wsum += weight[r];
      vtm_tb_report::check(first[r] >= 0, $sformatf("rec-wait %s: ring %0d took no tile", what, r));
      if (first[r] > lo) lo = first[r];
      if (last[r] < hi) hi = last[r];
    end
    for (int i = lo; i <= hi; i++) cnt[take_ring[i]]++;
    tot = (hi >= lo) ? hi - lo + 1 : 0;
    vtm_tb_report::check(
        tot >= wsum, $sformatf(
        "rec-wait %s: %0d tiles in the window of every ring, under a round (%0d)", what, tot, wsum
        ));
    for (int r = 0; r < int'(nr); r++) begin
      share = real'(tot) * real'(weight[r]) / real'(wsum);
      if (share <= 0.0) share = 1.0;
      vtm_tb_report::info($sformatf(
                          {
                            "rec-wait %s: ring %0d WEIGHT %0d: %0d of %0d tiles in the window ",
                            "(share %0.1f, %0.2f of it), %0d tiles in the phase, ",
                            "%0d record-wait cycles"
                          },
                          what,
                          r,
                          weight[r],
                          cnt[r],
                          tot,
                          share,
                          real'(cnt[r]) / share,
                          (last[r] >= 0) ? count_ring(
                              r
                          ) : 0,
                          rec_wait[r]
                          ));
      vtm_tb_report::check(real'(cnt[r]) >= 0.25 * share, $sformatf(
                           {
                             "rec-wait %s: ring %0d (WEIGHT %0d) took %0d of %0d tiles, ",
                             "less than a quarter of its share %0.1f"
                           },
                           what,
                           r,
                           weight[r],
                           cnt[r],
                           tot,
                           share
                           ));
    end
    vtm_tb_report::check(rec_wait[light] > 0, $sformatf(
                         {
                           "rec-wait %s: ring %0d's next tile never needed a record entry while ",
                           "every entry was in use (the case under test not reached)"
                         },
                         what,
                         light
                         ));
  endfunction

  function int unsigned count_ring(int r);
    int unsigned n;
    n = 0;
    foreach (take_ring[i]) if (take_ring[i] == r) n++;
    return n;
  endfunction

  // One phase: the jobs of every ring made first, then one doorbell per ring; completion and
  // checks.
  task phase(string what);
    vtm_job q[RINGS_LIMIT][$];
    longint unsigned t0;
    take_ring.delete();
    for (int r = 0; r < RINGS_LIMIT; r++) begin
      shape[r].delete();
      last_valid[r] = 1'b0;
      cur_job[r] = 0;
      rec_wait[r] = 0;
    end
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (cfg.testchip && r == 0) begin
        q[r].push_back(rw_job(r, 3, 3, 2, 3, 2, 83));
        q[r].push_back(rw_job(r, 4, 2, 0, 4, 8, 115));
      end else if (cfg.testchip) begin
        q[r].push_back(rw_job(r, 4, 4, 1, 2, 11, 80));
        q[r].push_back(rw_job(r, 4, 1, 1, 1, 3, 147));
      end else begin
        q[r].push_back(rw_job(r, 1, 1, 0, 1, 5, 200));
        q[r].push_back(rw_job(r, 1, 1, 0, 1, 5, 250));
      end
    end
    t0 = env.ctl.cycle;
    mon_on = 1'b1;
    for (int r = 0; r < int'(cfg.num_rings); r++) env.seq.submit(r, q[r]);
    finish_rings(RINGS_LIMIT'((1 << cfg.num_rings) - 1), 1'b0, 400_000);
    mon_on = 1'b0;
    vtm_tb_report::info(
        $sformatf("rec-wait %s: %0d tiles in %0d cycles", what, take_ring.size(), env.ctl.cycle - t0
        ));
    check_shares(what);
  endtask

  virtual task body();
    int lat;
    int only;
    if (!need_replay()) return;
    for (int r = 0; r < int'(cfg.num_rings); r++)
      weight[r] = cfg.testchip ? ((r == 0) ? 15 : 6) : ((r == 0) ? 1 : 15);
    light = cfg.testchip ? 1 : 0;
    for (int r = 0; r < int'(cfg.num_rings); r++) new_ring(r, 4, weight[r]);
    fork
      monitor();
    join_none
    n_jobs = 0;
    if (cfg.testchip) begin
      phase("read latency 40, write responses 800 to 1,500");
    end else begin
      if (!$value$plusargs("REC_WAIT_LAT=%d", only)) only = -1;
      for (int p = 0; p < 2; p++) begin
        lat = (p == 0) ? 40 : 1;
        if (only >= 0 && lat != only) continue;
        cfg.rd_latency = lat;
        cfg.wr_latency = lat;
        phase($sformatf("memory latency %0d", lat));
      end
    end
    min_jobs = n_jobs;
  endtask
endclass
