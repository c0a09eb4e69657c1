// wrdma_jm: model of the job manager and the path up to the output reorder, as far as the write
// DMA sees them (interfaces chapter: vtm_wr_vec_t, vtm_retire_t, vtm_status_wr_t,
// vtm_ctx_mask_t; descriptors chapter: status word, errors, abort).
// - Jobs run in free job contexts (ctx = ring * 2 + slot), at most max_active at once; each has
//   NT and m, V vectors of NT * m bytes at LLR_BASE + v * NT * m (memory formats chapter), its
//   LLR area placed at any byte (often just below a 4 KB page end) in pages of its own, or
//   (adjacent_pct) right after the previous job's area.
// - Vectors are dispatched in tiles of 1 .. tile_max vectors of one job, tiles of the active
//   jobs interleaved, with global sequence numbers; tag.job_last on a job's last vector.
// - A kill (abort, a tile read error, or an LLR write error reported in a retire) sets the
//   context's kill-mask bit 1 or 2 cycles after the decision; tiles dispatched after the bit is
//   set carry tag.killed (0 .. 2 of them), then the job dispatches no more (its stream stops
//   without job_last). A read-error tile carries tag.killed itself.
// - A job is complete when every dispatched vector was accepted and retired (the retire
//   pulses' nvec summed per context); then the mask bit of a killed job is cleared 1 .. 3 cycles
//   later, and the status word is written back if the job has flag 1: [3:0] status (ST_OK,
//   ST_RD_ERR, ST_WR_ERR, ST_ABORTED), [31:16] the job tag, at descriptor address + 56. The
//   context is free once the mask bit is clear and the status write is acknowledged.
class wrdma_jm;
  virtual tb_wrdma_if vif;
  wrdma_cfg cfg;
  wrdma_mem mem;
  wrdma_scoreboard sb;
  wrdma_vec_driver vdrv;
  wrdma_status_driver sdrv;
  vtm_rng rng;

  wrdma_job todo[$];
  wrdma_job act[CTX_LIMIT];
  longint unsigned t_free[CTX_LIMIT];
  vtm_ctx_mask_t mask;
  int unsigned seq;
  int unsigned n_job;
  longint unsigned next_tile;
  wrdma_job last_job;
  bit have_last;
  bit [AXI_AW-1:0] last_end;  // end of the last job's LLR area
  bit [AXI_AW-1:0] last_limit;  // end of the pages it was placed in
  longint unsigned next_start;
  bit [AXI_AW-1:0] ring_page[RINGS_LIMIT];
  int unsigned ring_idx[RINGS_LIMIT];
  bit ring_init[RINGS_LIMIT];
  // Statistics
  int unsigned n_started;
  int unsigned n_completed;
  int unsigned n_killed;
  int unsigned n_aborted;
  int unsigned n_wr_err_jobs;
  int unsigned n_rd_err_jobs;
  int unsigned n_status;
  int unsigned n_ctx_used;
  int unsigned n_adjacent;
  bit ctx_used[CTX_LIMIT];

  function new(virtual tb_wrdma_if vif_i, wrdma_cfg cfg_i, wrdma_mem mem_i, wrdma_scoreboard sb_i,
               wrdma_vec_driver vdrv_i, wrdma_status_driver sdrv_i);
    vif  = vif_i;
    cfg  = cfg_i;
    mem  = mem_i;
    sb   = sb_i;
    vdrv = vdrv_i;
    sdrv = sdrv_i;
    rng  = new(64'(cfg.seed) * 64'd47 + 64'd1);
    mask = '0;
  endfunction

  // One job for the todo list; m is the bits per symbol (2, 4, 6 or 8).
  function wrdma_job add_job(int unsigned nt, int unsigned m, int unsigned nvec, bit status_wb,
                             int abort_at);
    wrdma_job j;
    j = new();
    j.id = n_job++;
    j.nt = nt;
    j.m = m;
    j.nbytes = nt * m;
    j.nvec = nvec;
    j.status_wb = status_wb;
    j.tag = 16'(rng.range(0, 65535));
    j.abort_at = abort_at;
    todo.push_back(j);
    return j;
  endfunction

  // cfg.n_jobs random jobs.
  function void gen_jobs();
    int unsigned m;
    int abort_at;
    int unsigned nvec;
    for (int unsigned i = 0; i < cfg.n_jobs; i++) begin
      do m = 2 * rng.range(1, 4); while (!cfg.m_mask[m/2-1]);
      nvec = rng.range(cfg.v_min, cfg.v_max);
      abort_at = rng.pct(cfg.abort_pct) ? int'(rng.range(0, nvec - 1)) : -1;
      void'(add_job(rng.range(cfg.nt_min, cfg.nt_max), m, nvec, rng.pct(cfg.status_pct), abort_at));
    end
  endfunction

  // LLR base of a job of total bytes: with adjacent_pct right after the previous job's area
  // (which may be another context's, still being written), else in new pages.
  function bit [AXI_AW-1:0] place(int unsigned total);
    int unsigned off;
    int unsigned np;
    bit [AXI_AW-1:0] base;
    if (have_last && rng.pct(cfg.adjacent_pct) && last_end + AXI_AW'(total) <= last_limit) begin
      base = last_end;
      n_adjacent++;
    end else begin
      if (rng.pct(cfg.page_end_pct)) off = 4096 - rng.range(1, 64);
      else off = rng.range(0, 4095);
      np = (off + total + 4095) / 4096 + 3;
      base = mem.alloc_pages(np) + AXI_AW'(off);
      last_limit = (base & ~AXI_AW'(12'hFFF)) + AXI_AW'(np * 4096);
      have_last = 1'b1;
    end
    last_end = base + AXI_AW'(total);
    return base;
  endfunction

  function wrdma_status new_status(int unsigned ring, wrdma_job j, bit [31:0] data);
    wrdma_status s;
    if (!ring_init[ring] || ring_idx[ring] == 64) begin
      ring_page[ring] = mem.alloc_pages(1);
      ring_idx[ring]  = 0;
      ring_init[ring] = 1'b1;
    end
    s = new();
    s.ring = ring;
    s.job = j;
    s.data = data;
    s.addr = ring_page[ring] + AXI_AW'(64 * ring_idx[ring] + 4 * DW_STATUS);
    ring_idx[ring]++;
    n_status++;
    return s;
  endfunction

  function void kill(wrdma_job j, longint unsigned now);
    if (j.kill_pending || j.killed || j.completed) return;
    j.kill_pending = 1'b1;
    j.t_kill = now + rng.range(1, 2);
  endfunction

  function void on_vec_accepted(wrdma_vec v, longint unsigned now);
    v.job.accepted++;
  endfunction

  function void on_retire(vtm_retire_t r, longint unsigned now);
    wrdma_job j;
    j = act[r.ctx];
    if (j == null || j.completed) begin
      vtm_tb_report::error(
          $sformatf(
          "cycle %0d: retire {ctx %0d, nvec %0d} with no job in flight", now, r.ctx, r.nvec));
      return;
    end
    j.retired += r.nvec;
    if (j.retired > j.accepted) begin
      vtm_tb_report::error($sformatf(
                           "cycle %0d: %s: %0d vectors retired, %0d handed over",
                           now,
                           j.sprint(),
                           j.retired,
                           j.accepted
                           ));
    end
    if (r.err) begin
      if (!j.wr_err) n_wr_err_jobs++;
      j.wr_err = 1'b1;
      if (cfg.kill_on_err) kill(j, now);
    end
  endfunction

  function void dispatch(longint unsigned now);
    wrdma_job cand[$];
    wrdma_job j;
    int unsigned n;
    bit tk;
    if (now < next_tile || vdrv.q.size() >= cfg.queue_max) return;
    foreach (act[c])
    if (act[c] != null && !act[c].stopped && act[c].next_v < act[c].nvec) cand.push_back(act[c]);
    if (cand.size() == 0) return;
    j = cand[rng.range(0, cand.size()-1)];
    if (last_job != null && rng.pct(cfg.same_job_pct)) begin
      foreach (cand[i]) if (cand[i] == last_job) j = last_job;
    end
    last_job = j;
    tk = 1'b0;
    if (j.killed) begin
      if (j.post_kill_tiles == 0) begin
        j.stopped = 1'b1;
        return;
      end
      j.post_kill_tiles--;
      tk = 1'b1;
    end else if (rng.pct(cfg.rd_err_pct)) begin
      tk = 1'b1;
      if (!j.rd_err) n_rd_err_jobs++;
      j.rd_err = 1'b1;
      kill(j, now);
    end
    n = rng.range(1, cfg.tile_max);
    if (n > j.nvec - j.next_v) n = j.nvec - j.next_v;
    for (int unsigned i = 0; i < n; i++) begin
      wrdma_vec v;
      v = new();
      v.job = j;
      v.ctx = j.ctx;
      v.ring = j.ring;
      v.seq = seq;
      seq = (seq + 1) % (1 << SEQ_W);
      v.vec_index = j.next_v;
      v.addr = j.vec_addr(j.next_v);
      v.nbytes = j.nbytes;
      for (int unsigned b = 0; b < j.nbytes; b++) begin
        // An LLR is in -C .. C: never -128.
        do v.llr[b] = 8'(rng.range(0, 255)); while (v.llr[b] == 8'h80);
      end
      v.job_last = (j.next_v == j.nvec - 1);
      v.tag_killed = tk;
      v.capture = rng.pct(5);
      j.next_v++;
      j.dispatched++;
      vdrv.q.push_back(v);
    end
    if (j.abort_at >= 0 && int'(j.next_v) > j.abort_at && !j.aborted) begin
      j.aborted = 1'b1;
      n_aborted++;
      j.kill_pending = 1'b1;
      j.t_kill = now + rng.range(0, 20);
    end
    if (rng.pct(cfg.long_gap_pct)) next_tile = now + rng.range(cfg.long_gap_min, cfg.long_gap_max);
    else next_tile = now + rng.range(0, cfg.tile_gap_max);
  endfunction

  function void drive(longint unsigned now);
    int unsigned nact;
    int free_c[$];
    for (int c = 0; c < CTX_LIMIT; c++) begin
      wrdma_job j;
      j = act[c];
      if (j == null) continue;
      if (j.kill_pending && !j.killed && !j.completed && now >= j.t_kill) begin
        j.killed = 1'b1;
        j.kill_pending = 1'b0;
        j.post_kill_tiles = rng.range(0, 2);
        mask[c] = 1'b1;
        sb.on_mask(c, 1'b1, now);
        n_killed++;
      end
      if (!j.completed && (j.stopped || j.next_v == j.nvec) && j.accepted == j.dispatched &&
          j.retired == j.dispatched) begin
        j.completed = 1'b1;
        j.kill_pending = 1'b0;
        n_completed++;
        if (j.killed) begin
          j.clr_pending = 1'b1;
          j.t_clr = now + rng.range(1, 3);
        end
        if (j.status_wb) begin
          bit [3:0] code;
          code = j.rd_err ? ST_RD_ERR : (j.wr_err ? ST_WR_ERR : (j.aborted ? ST_ABORTED : ST_OK));
          j.st = new_status(j.ring, j, {j.tag, 12'h000, code});
          sdrv.q.push_back(j.st);
        end
      end
      if (j.clr_pending && now >= j.t_clr) begin
        j.clr_pending = 1'b0;
        j.mask_clear = 1'b1;
        mask[c] = 1'b0;
        sb.on_mask(c, 1'b0, now);
      end
      if (j.completed && (!j.killed || j.mask_clear) && (j.st == null || j.st.acked)) begin
        j.freed = 1'b1;
        act[c] = null;
        t_free[c] = now + 4;
      end
    end
    // Start a job in a free context.
    nact = 0;
    foreach (act[c]) if (act[c] != null) nact++;
    if (todo.size() > 0 && nact < cfg.max_active && now >= next_start) begin
      for (int c = 0; c < CTX_LIMIT; c++) begin
        if (act[c] == null && now >= t_free[c]) free_c.push_back(c);
      end
      if (free_c.size() > 0) begin
        wrdma_job j;
        int c;
        c = free_c[rng.range(0, free_c.size()-1)];
        j = todo.pop_front();
        j.ctx = c;
        j.ring = c / CTX_PER_RING;
        j.base = place(j.nvec * j.nbytes);
        j.t_start = now;
        act[c] = j;
        sb.jobs.push_back(j);
        n_started++;
        if (!ctx_used[c]) n_ctx_used++;
        ctx_used[c] = 1'b1;
        next_start  = now + cfg.job_gap;
      end
    end
    dispatch(now);
    // Status writes not tied to a job of the test (another ring's job manager traffic).
    if (!done() && cfg.extra_status_pm > 0 && rng.range(0, 999) < cfg.extra_status_pm) begin
      wrdma_status s;
      s = new_status(rng.range(0, RINGS_LIMIT - 1), null, 32'(rng.next()));
      sdrv.q.push_back(s);
    end
    vif.kill_mask = mask;
  endfunction

  function bit done();
    if (todo.size() > 0) return 1'b0;
    foreach (act[c]) if (act[c] != null) return 1'b0;
    return 1'b1;
  endfunction
endclass
