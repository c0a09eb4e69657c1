// top_qr_interval: the QR engine target of the performance chapter, measured at the top in the
// macro-cell configuration by watching each engine's ports in vtm_top through the bound probe
// (tile-buffer-to-engine and engine-to-distributor handshakes). For every NR x NT (NR >= NT) one
// job of 64 vectors, 64-QAM, K = 4 (the lanes are not the bottleneck), G = 4 (16 tiles of four
// y vectors), and in the middle of them a 4 x 4 job of 240 vectors with G = 12, whose two TILE_Y
// tiles per group run through the rotation replay while the engines take the TILE_H tiles; all
// eleven jobs on one ring so that both engines are offered a stream of tiles; memory at exactly
// 40 cycles, no back-pressure.
// Per TILE_H tile and engine:
// - start: the cycle the engine takes the tile's first element; offer: the first cycle that
//   element is valid;
// - interval check: a tile the engine kept waiting (start later than offer) must start within
//   40 cycles of the previous tile's start on that engine;
// - latency: start to the cycle the tile's first vector is valid at the engine's output (H-in
//   to R-out), at most 200 cycles.
// Printed per size and engine (and for the TILE_H tiles of the G = 12 job on their own): tiles,
// smallest and largest start-to-start interval, the largest interval of a tile that was kept
// waiting, smallest and largest latency. The replay must have passed vectors meanwhile. Results
// are checked against the model by the scoreboard. Macro-cell configuration only.
class top_qr_interval extends vtm_test_base;
  localparam int unsigned NumEng = 2;
  int unsigned target_interval = 40;
  int unsigned target_latency = 200;
  // Per engine: tile starts not yet matched with their first output vector
  longint unsigned start_q[NumEng][$];
  int unsigned size_q[NumEng][$];  // NR * 8 + NT of the tile; 0 for a multi-tile group's TILE_H
  // Per size (NR * 8 + NT) and engine
  int unsigned n_tiles[40][NumEng];
  longint unsigned int_min[40][NumEng];
  longint unsigned int_max[40][NumEng];
  longint unsigned int_wait_max[40][NumEng];
  longint unsigned lat_min[40][NumEng];
  longint unsigned lat_max[40][NumEng];
  int unsigned n_int_miss;
  int unsigned n_lat_miss;
  int unsigned n_lat;
  longint unsigned out_stall[NumEng];  // cycles an output vector waited for the distributor

  function new(vtm_env env_i);
    super.new("top_qr_interval", env_i);
    min_jobs = 11;
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 400_000;
  endfunction

  function void note_start(int e, int unsigned sz, longint unsigned now, longint unsigned offer,
                           longint unsigned prev);
    longint unsigned gap;
    start_q[e].push_back(now);
    size_q[e].push_back(sz);
    n_tiles[sz][e]++;
    if (prev == 0) return;
    gap = now - prev;
    if (gap < int_min[sz][e] || int_min[sz][e] == 0) int_min[sz][e] = gap;
    if (gap > int_max[sz][e]) int_max[sz][e] = gap;
    if (now > offer) begin
      // The engine kept this tile waiting: it must have been within its interval.
      if (gap > int_wait_max[sz][e]) int_wait_max[sz][e] = gap;
      if (gap > target_interval) begin
        n_int_miss++;
        vtm_tb_report::error($sformatf(
                             {
                               "QR engine %0d: %0dx%0d tile offered at cycle %0d, taken at %0d, ",
                               "%0d cycles after the previous tile (target %0d)"
                             },
                             e,
                             sz / 8,
                             sz % 8,
                             offer,
                             now,
                             gap,
                             target_interval
                             ));
      end
    end
  endfunction

  function void note_output(int e, longint unsigned now);
    longint unsigned lat;
    int unsigned sz;
    if (start_q[e].size() == 0) begin
      vtm_tb_report::error($sformatf("QR engine %0d: output vector with no tile started", e));
      return;
    end
    lat = now - start_q[e].pop_front();
    sz  = size_q[e].pop_front();
    n_lat++;
    if (lat < lat_min[sz][e] || lat_min[sz][e] == 0) lat_min[sz][e] = lat;
    if (lat > lat_max[sz][e]) lat_max[sz][e] = lat;
    vtm_tb_report::check(lat <= target_latency, $sformatf(
                         "QR engine %0d: %0dx%0d tile, H-in to R-out %0d cycles, target %0d",
                         e,
                         sz / 8,
                         sz % 8,
                         lat,
                         target_latency
                         ));
    if (lat > target_latency) n_lat_miss++;
  endfunction

  // Watches both engines' input and output handshakes, sampled mid-cycle.
  task engine_monitor();
    bit in_v[NumEng];
    bit in_r[NumEng];
    bit in_first[NumEng];
    int unsigned in_sz[NumEng];
    bit out_v[NumEng];
    bit out_r[NumEng];
    bit out_last[NumEng];
    bit offered[NumEng];
    bit out_open[NumEng];
    longint unsigned offer_t[NumEng];
    longint unsigned prev_t[NumEng];
    longint unsigned now;
    foreach (offered[e]) begin
      offered[e]  = 1'b0;
      out_open[e] = 1'b0;
      prev_t[e]   = 0;
    end
    forever begin
      @(negedge env.ctl.clk_i);
      now = env.ctl.cycle;
      for (int e = 0; e < NumEng; e++) begin
        in_v[e] = probe.tb_qr_valid[e];
        in_r[e] = probe.tb_qr_ready[e];
        in_first[e] = probe.tb_qr_data[e].first;
        in_sz[e] = probe.tb_qr_data[e].hdr.group_last ? 8 * int'(
            probe.tb_qr_data[e].hdr.params.nr) + int'(probe.tb_qr_data[e].hdr.params.nt) : 0;
        out_v[e] = probe.qr_dist_valid[e];
        out_r[e] = probe.qr_dist_ready[e];
        out_last[e] = probe.qr_dist_last[e];
      end
      for (int e = 0; e < NumEng; e++) begin
        if (in_v[e] && in_first[e] && !offered[e]) begin
          offered[e] = 1'b1;
          offer_t[e] = now;
        end
        if (in_v[e] && in_r[e] && in_first[e]) begin
          note_start(e, in_sz[e] % 40, now, offer_t[e], prev_t[e]);
          prev_t[e]  = now;
          offered[e] = 1'b0;
        end
        if (out_v[e] && !out_open[e]) begin
          note_output(e, now);
          out_open[e] = 1'b1;
        end
        if (out_v[e] && out_r[e] && out_last[e]) out_open[e] = 1'b0;
        if (out_v[e] && !out_r[e]) out_stall[e]++;
      end
    end
  endtask

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    int unsigned sz;
    longint unsigned rep0;
    if (cfg.testchip) begin
      vtm_tb_report::error("top_qr_interval: written for the macro-cell configuration");
      return;
    end
    if (!need_replay()) return;
    rep0 = env.recmon.n_rep_vec;
    env.regs.set_irq_enable(4'b0011);
    fork
      engine_monitor();
    join_none
    new_ring(0, 16);
    for (int unsigned nt = 1; nt <= 4; nt++)
      for (int unsigned nr = nt; nr <= 4; nr++) begin
        j = env.seq.new_job();
        j.want_nt = nt;
        j.want_nr = nr;
        j.want_modu = MOD_QAM64;
        j.want_k = 4;
        j.want_g = Y_PER_TILE;
        j.want_count = 64;
        j.want_flags = 3;
        j.want_compact = 1;
        env.seq.rand_job(j);
        env.seq.place(j);
        jobs.push_back(j);
        if (nt == 2 && nr == 4) begin
          // The G = 12 job: 20 groups of one TILE_H and two TILE_Y tiles.
          j = env.seq.new_job();
          j.want_nt = 4;
          j.want_nr = 4;
          j.want_modu = MOD_QAM64;
          j.want_k = 4;
          j.want_g = 12;
          j.want_count = 240;
          j.want_flags = 3;
          j.want_compact = 1;
          env.seq.rand_job(j);
          env.seq.place(j);
          jobs.push_back(j);
        end
      end
    env.seq.submit(0, jobs);
    finish_rings(8'h01);
    repeat (50) @(env.ctl.cb);
    for (int unsigned nt = 1; nt <= 4; nt++)
      for (int unsigned nr = nt; nr <= 4; nr++) begin
        sz = 8 * nr + nt;
        for (int e = 0; e < NumEng; e++)
        vtm_tb_report::info($sformatf(
                            {
                              "QR engine %0d %0dx%0d: %0d tiles, ",
                              "start to start %0d .. %0d cycles ",
                              "(%0d at most for a tile kept waiting; target %0d), ",
                              "H-in to R-out %0d .. %0d cycles (target %0d or less)"
                            },
                            e,
                            nr,
                            nt,
                            n_tiles[sz][e],
                            int_min[sz][e],
                            int_max[sz][e],
                            int_wait_max[sz][e],
                            target_interval,
                            lat_min[sz][e],
                            lat_max[sz][e],
                            target_latency
                            ));
      end
    for (int e = 0; e < NumEng; e++)
      vtm_tb_report::info($sformatf(
                          {
                            "QR engine %0d 4x4 G=12 (TILE_H tiles, replay running): %0d tiles, ",
                            "start to start %0d .. %0d cycles ",
                            "(%0d at most for a tile kept waiting; target %0d), ",
                            "H-in to R-out %0d .. %0d cycles (target %0d or less)"
                          },
                          e,
                          n_tiles[0][e],
                          int_min[0][e],
                          int_max[0][e],
                          int_wait_max[0][e],
                          target_interval,
                          lat_min[0][e],
                          lat_max[0][e],
                          target_latency
                          ));
    vtm_tb_report::check(
        n_tiles[0][0] + n_tiles[0][1] == 20, $sformatf(
        "QR engines: %0d TILE_H tiles of the G = 12 job, it has 20", n_tiles[0][0] + n_tiles[0][1]
        ));
    vtm_tb_report::info(
        $sformatf("rotation replay: %0d vectors during the test", env.recmon.n_rep_vec - rep0));
    vtm_tb_report::check(
        env.recmon.n_rep_vec - rep0 == 20 * 8, $sformatf(
        "rotation replay: %0d vectors, the G = 12 job has %0d", env.recmon.n_rep_vec - rep0, 20 * 8
        ));
    for (int e = 0; e < NumEng; e++)
      vtm_tb_report::check(
          start_q[e].size() == 0, $sformatf(
          "QR engine %0d: %0d tiles started without an output vector", e, start_q[e].size()));
    vtm_tb_report::check(n_lat == 10 * 16 + 20, $sformatf(
                         "QR engines: %0d tiles measured, the jobs have %0d", n_lat, 10 * 16 + 20));
    for (int e = 0; e < NumEng; e++)
      vtm_tb_report::info($sformatf(
                          {
                            "QR engine %0d: %0d cycles with an output vector ",
                            "waiting for the distributor"
                          },
                          e,
                          out_stall[e]
                          ));
    vtm_tb_report::info($sformatf(
                        {
                          "QR engines: %0d tiles, %0d kept waiting past the %0d-cycle interval, ",
                          "%0d above %0d cycles latency"
                        },
                        n_lat,
                        n_int_miss,
                        target_interval,
                        n_lat_miss,
                        target_latency
                        ));
  endtask
endclass
