// top_replay_store_full: the direction store full (both configurations). Every ring runs one
// job whose groups need a record entry (G from 5 to 12, 4 x 4 or 2 x 2, small K) while the
// replay falls behind, in two parts:
// - write back-pressure: the memory takes one write beat in 50 and answers B late, so the
//   output reorder buffer fills, the lanes and the distributor stop and the groups in flight
//   keep their entries; after 40,000 cycles the memory is fast again;
// - slow reads: read latency 400 to 700 cycles and one read beat in four, so TILE_Y tiles wait
//   for their y vectors while their groups hold entries.
// Through the bound probes, the record-entry monitor follows every entry (vtm_rec_monitor); this
// test counts the cycles in which every entry of every engine is in use while some ring's next
// tile is a TILE_H tile that needs an entry (the job manager holds it), and requires such cycles
// in at least one part. Results are bit-exact against the model, and after each part every
// record entry and R store entry is free.
class top_replay_store_full extends vtm_test_base;
  vtm_rng rng;
  int unsigned ring_g[RINGS_LIMIT];
  int unsigned ring_count[RINGS_LIMIT];
  bit ring_on[RINGS_LIMIT];
  vtm_job pending[RINGS_LIMIT][$];
  bit mon_on;
  longint unsigned n_held;  // every entry in use, a TILE_H that needs one waiting
  longint unsigned n_full;  // every entry of every engine in use
  int unsigned n_jobs;

  function new(vtm_env env_i);
    super.new("top_replay_store_full", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  // Ring r's next tile needs a record entry: it has dispatched tiles of its job, the last one
  // closed a group, and the next group has more than Y_PER_TILE vectors.
  function bit next_needs_entry(int r);
    vtm_tile_hdr_t h;
    int unsigned   s;
    int unsigned   n;
    if (!ring_on[r] || !env.recmon.last_hdr_valid[r]) return 1'b0;
    h = env.recmon.last_hdr[r];
    if (h.job_last || !h.group_last) return 1'b0;
    s = int'(h.vec_first) + int'(h.nvec);
    if (s >= ring_count[r]) return 1'b0;
    n = ring_count[r] - s;
    if (n > ring_g[r]) n = ring_g[r];
    return n > Y_PER_TILE;
  endfunction

  task monitor();
    bit full;
    bit wait_h;
    forever begin
      @(negedge env.ctl.clk_i);
      if (!mon_on) continue;
      full = 1'b1;
      for (int e = 0; e < int'(cfg.num_qr); e++)
      if (env.recmon.n_busy[e] != env.recmon.depth) full = 1'b0;
      if (!full) continue;
      n_full++;
      wait_h = 1'b0;
      for (int r = 0; r < int'(cfg.num_rings); r++) if (next_needs_entry(r)) wait_h = 1'b1;
      if (wait_h) n_held++;
    end
  endtask


  task submit_all();
    for (int r = 0; r < int'(cfg.num_rings); r++) env.seq.submit(r, pending[r]);
  endtask

  function void restore_memory();
    cfg.wready_pct  = 80;
    cfg.awready_pct = 80;
    cfg.wr_latency  = 40;
    cfg.wr_jitter   = 8;
    cfg.rd_latency  = 40;
    cfg.rd_jitter   = 8;
    cfg.rvalid_pct  = 85;
  endfunction

  virtual task body();
    if (!need_replay()) return;
    rng = new(64'(cfg.seed) * 64'd389 + 64'd11);
    env.regs.set_irq_enable(4'b0011);
    fork
      monitor();
    join_none
    // Write back-pressure.
    cfg.wready_pct  = 2;
    cfg.awready_pct = 30;
    cfg.wr_latency  = 200;
    part_jobs("write back-pressure", 40_000);
    // Slow reads.
    cfg.rd_latency = 400;
    cfg.rd_jitter  = 300;
    cfg.rvalid_pct = 25;
    part_jobs("slow reads", 60_000);
    min_jobs = n_jobs;
    vtm_tb_report::info($sformatf(
                        {
                          "direction store full: %0d cycles with every entry in use, ",
                          "%0d with a TILE_H tile held"
                        },
                        n_full,
                        n_held
                        ));
    vtm_tb_report::check(n_held > 0, $sformatf(
                         {
                           "the record entries were never all in use ",
                           "with a TILE_H tile waiting for one (largest in use: %s)"
                         },
                         env.recmon.figures()
                         ));
  endtask

  // The jobs of one part: made first (memory and model), then submitted together.
  task part_jobs(string what, longint unsigned slow_cycles);
    vtm_job j;
    bit [RINGS_LIMIT-1:0] mask;
    longint unsigned full0;
    longint unsigned held0;
    longint unsigned t0;
    full0 = n_full;
    held0 = n_held;
    mask  = '0;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      pending[r].delete();
      j = env.seq.new_job();
      j.want_nt = (r % 2 == 0) ? 4 : 2;
      j.want_nr = j.want_nt;
      j.want_modu = int'(rng.range(0, 1));
      j.want_k = rng.range(1, 2);
      j.want_g = rng.range(5, 12);
      j.want_count = rng.range(96, 160);
      j.want_flags = 3;
      j.want_compact = 1;
      env.seq.rand_job(j);
      env.seq.place(j);
      n_jobs++;
      pending[r].push_back(j);
      ring_g[r] = j.g;
      ring_count[r] = j.count;
      mask[r] = 1'b1;
    end
    for (int r = 0; r < int'(cfg.num_rings); r++) new_ring(r, 4);
    foreach (ring_on[r]) begin
      env.recmon.last_hdr_valid[r] = 1'b0;
      ring_on[r] = r < int'(cfg.num_rings);
    end
    mon_on = 1'b1;
    t0 = env.ctl.cycle;
    submit_all();
    while (env.ctl.cycle - t0 < slow_cycles) @(env.ctl.cb);
    restore_memory();
    finish_rings(mask, 1'b1, 1_500_000);
    mon_on = 1'b0;
    foreach (ring_on[r]) ring_on[r] = 1'b0;
    env.recmon.check_drained($sformatf("after the %s part", what));
    vtm_tb_report::info($sformatf(
                        {
                          "%s: %0d cycles with every record entry in use, ",
                          "%0d of them with a TILE_H tile held for an entry; %s"
                        },
                        what,
                        n_full - full0,
                        n_held - held0,
                        env.recmon.figures()
                        ));
  endtask
endclass
