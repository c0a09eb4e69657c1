// vtm_rec_monitor: follows the record entries of the rotation replay from the block's internal
// handshakes (probes vtm_top_probe_if and vtm_rep_probe_if), as the chapter on the rotation
// replay and the tile header define them, and checks them every cycle:
// - a TILE_H tile of a group with more than one tile (group_last 0) takes a free entry of its
//   engine, the lowest free one (an entry freed in the last few cycles before the previous tile
//   command may still look busy to the job manager), with the entry's generation bit flipped;
//   a single-tile group carries rec = rec_gen = 0;
// - a TILE_Y tile names a busy entry of its engine with the same context and generation;
// - the R store: vector 0 of a TILE_H tile with group_last 0 entering the distributor carries
//   the entry's R (held by that group, same generation); every replay vector entering the
//   distributor names the entry its group holds, with the same context and generation;
// - a free pulse names a busy entry whose group's last vector has left the replay and whose R
//   reached the distributor (the distributor sends in tile order, so it sent the R first);
// - an entry of a killed context still busy when the context's kill mask bit falls (the context
//   is freed) is freed with it; an entry of a killed context taken again before that is counted
//   as freed with the context.
// Counts entries in use per engine (largest seen, cycles with every entry in use) for the tests,
// and check_drained() checks that every entry and R store entry is free (all rings idle).
// Runs only when both probes are bound (replay builds); active() says so.
class vtm_rec_monitor;
  localparam int unsigned RecLim = REC_DEPTH_MAX;
  localparam int unsigned FreeLag = 4;  // cycles a free may take to reach the dispatch decision
  virtual vtm_top_probe_if top;
  virtual vtm_rep_probe_if rep;
  virtual vtm_ctl_if ctl;
  vtm_tb_cfg cfg;
  int unsigned depth;
  bit running;
  // Entry state per engine and entry
  bit busy[QR_LIMIT][RecLim];
  bit gen[QR_LIMIT][RecLim];
  bit gen_known[QR_LIMIT][RecLim];
  bit [CTX_W-1:0] owner[QR_LIMIT][RecLim];
  bit r_written[QR_LIMIT][RecLim];
  bit last_out[QR_LIMIT][RecLim];  // the group's last vector left the replay
  int unsigned rep_out[QR_LIMIT][RecLim];  // replay vectors of the entry's group so far
  longint unsigned freed_t[QR_LIMIT][RecLim];
  longint unsigned prev_cmd_t;
  // Figures
  int unsigned n_busy[QR_LIMIT];
  int unsigned max_busy[QR_LIMIT];
  longint unsigned cycles_full[QR_LIMIT];  // every entry of the engine in use
  longint unsigned cycles_all_full;  // every entry of every engine in use
  longint unsigned n_alloc;
  longint unsigned n_tile_y;
  longint unsigned n_rep_vec;
  longint unsigned n_free_pulse;
  longint unsigned n_free_kill;
  int unsigned n_errors;
  // Last tile command per ring (for tests that know what a ring dispatches next)
  vtm_tile_hdr_t last_hdr[RINGS_LIMIT];
  bit last_hdr_valid[RINGS_LIMIT];
  longint unsigned last_cmd_t[RINGS_LIMIT];

  function new(vtm_tb_cfg cfg_i, virtual vtm_ctl_if ctl_i);
    cfg = cfg_i;
    ctl = ctl_i;
  endfunction

  function bit active();
    return running;
  endfunction

  function void clear();
    foreach (busy[e, i]) begin
      busy[e][i] = 1'b0;
      gen[e][i] = 1'b0;
      gen_known[e][i] = 1'b0;
      owner[e][i] = '0;
      r_written[e][i] = 1'b0;
      last_out[e][i] = 1'b0;
      rep_out[e][i] = 0;
      freed_t[e][i] = 0;
    end
    foreach (n_busy[e]) n_busy[e] = 0;
    foreach (last_hdr_valid[r]) last_hdr_valid[r] = 1'b0;
    prev_cmd_t = 0;
  endfunction

  function void fail(string s);
    n_errors++;
    vtm_tb_report::error($sformatf("record entries (cycle %0d): %s", ctl.cycle, s));
  endfunction

  function void free_entry(int e, int i, longint unsigned now);
    busy[e][i] = 1'b0;
    r_written[e][i] = 1'b0;
    last_out[e][i] = 1'b0;
    freed_t[e][i] = now;
    n_busy[e]--;
  endfunction

  function void on_tile_cmd(int e, vtm_tile_hdr_t h, longint unsigned now,
                            bit [CTX_LIMIT-1:0] kill);
    int i;
    i = int'(h.rec);
    last_hdr[h.ring] = h;
    last_hdr_valid[h.ring] = 1'b1;
    last_cmd_t[h.ring] = now;
    if (h.kind == TILE_H && h.group_last) begin
      if (h.rec != 0 || h.rec_gen != 0)
        fail($sformatf(
             "engine %0d: single-tile group (ring %0d vector %0d) with rec %0d gen %0d",
             e,
             h.ring,
             h.vec_first,
             h.rec,
             h.rec_gen
             ));
    end else if (h.kind == TILE_H) begin
      n_alloc++;
      if (i >= int'(depth)) begin
        fail($sformatf(
             "engine %0d: TILE_H of ring %0d takes entry %0d, REC_DEPTH %0d", e, h.ring, i, depth));
        return;
      end
      if (busy[e][i]) begin
        if (kill[owner[e][i]]) begin
          n_free_kill++;
          free_entry(e, i, now);
        end else begin
          fail($sformatf(
               {
                 "engine %0d: TILE_H of ring %0d vector %0d takes entry %0d, ",
                 "still held by context %0d"
               },
               e,
               h.ring,
               h.vec_first,
               i,
               owner[e][i]
               ));
          return;
        end
      end
      for (int j = 0; j < i; j++)
      if (!busy[e][j] && freed_t[e][j] + FreeLag < prev_cmd_t)
        fail($sformatf(
             {
               "engine %0d: TILE_H of ring %0d takes entry %0d ",
               "while entry %0d is free since cycle %0d"
             },
             e,
             h.ring,
             i,
             j,
             freed_t[e][j]
             ));
      if (gen_known[e][i] && h.rec_gen == gen[e][i])
        fail($sformatf(
             "engine %0d: entry %0d allocated again with the same generation bit %0d",
             e,
             i,
             h.rec_gen
             ));
      busy[e][i] = 1'b1;
      gen[e][i] = h.rec_gen;
      gen_known[e][i] = 1'b1;
      owner[e][i] = h.ctx;
      r_written[e][i] = 1'b0;
      last_out[e][i] = 1'b0;
      rep_out[e][i] = 0;
      n_busy[e]++;
      if (n_busy[e] > max_busy[e]) max_busy[e] = n_busy[e];
    end else begin
      n_tile_y++;
      if (i >= int'(depth) || !busy[e][i] || owner[e][i] != h.ctx || gen[e][i] != h.rec_gen)
        fail($sformatf(
             "engine %0d: TILE_Y of ring %0d context %0d vector %0d names entry %0d gen %0d (%s)",
             e,
             h.ring,
             h.ctx,
             h.vec_first,
             i,
             h.rec_gen,
             (i < int'(depth) && busy[e][i]) ? $sformatf(
                 "held by context %0d gen %0d", owner[e][i], gen[e][i]
             ) : "free"
             ));
    end
  endfunction

  task run();
    bit [CTX_LIMIT-1:0] kill_q;
    bit [CTX_LIMIT-1:0] kill;
    bit all_full;
    longint unsigned now;
    vtm_tile_hdr_t h;
    int i;
    // The probes publish their handles at time 0.
    @(ctl.cb);
    top   = vtm_probe_pkg::top_vif;
    rep   = vtm_probe_pkg::rep_vif;
    depth = vtm_probe_pkg::rec_depth;
    if (top == null || rep == null || depth == 0) return;
    if (depth > RecLim) begin
      fail($sformatf("REC_DEPTH %0d above REC_DEPTH_MAX %0d", depth, RecLim));
      return;
    end
    running = 1'b1;
    clear();
    kill_q = '0;
    forever begin
      @(negedge ctl.clk_i);
      now = ctl.cycle;
      if (top.rst_n !== 1'b1) begin
        clear();
        kill_q = '0;
        continue;
      end
      kill = top.kill_mask;
      // R store writes: vector 0 of a multi-tile group's TILE_H tile leaving its QR engine.
      for (int e = 0; e < int'(top.num_qr); e++) begin
        if (!(top.qr_dist_valid[e] && top.qr_dist_ready[e])) continue;
        h = top.qr_dist_hdr[e];
        if (h.kind != TILE_H || h.group_last || top.qr_dist_vec[e] != 0) continue;
        i = int'(h.rec);
        if (i >= int'(depth) || !busy[e][i] || gen[e][i] != h.rec_gen || owner[e][i] != h.ctx)
          fail($sformatf(
               {
                 "engine %0d: R of ring %0d vector %0d for entry %0d gen %0d, ",
                 "entry not held by that group"
               },
               e,
               h.ring,
               h.vec_first,
               i,
               h.rec_gen
               ));
        else r_written[e][i] = 1'b1;
      end
      // R store reads: every replay vector.
      for (int e = 0; e < int'(top.num_qr); e++) begin
        if (!(rep.rep_dist_valid[e] && rep.rep_dist_ready[e])) continue;
        h = rep.rep_dist_hdr[e];
        i = int'(h.rec);
        n_rep_vec++;
        if (h.kind != TILE_Y)
          fail($sformatf(
               "engine %0d: replay output vector with a TILE_H header (ring %0d)", e, h.ring));
        // The group's R may still wait in the distributor's QR queue: it is checked when the
        // group ends (free pulse), after the distributor has sent every vector of the group.
        if (i >= int'(depth) || !busy[e][i] || gen[e][i] != h.rec_gen || owner[e][i] != h.ctx)
          fail($sformatf(
               "engine %0d: replay vector of ring %0d tile vector %0d names entry %0d gen %0d: %s",
               e,
               h.ring,
               h.vec_first,
               i,
               h.rec_gen,
               (i < int'(depth) && busy[e][i]) ? $sformatf(
                   "held by context %0d with gen %0d", owner[e][i], gen[e][i]
               ) : "entry free"
               ));
        else begin
          rep_out[e][i]++;
          if (h.group_last && rep.rep_dist_last[e]) last_out[e][i] = 1'b1;
        end
      end
      // Free pulses.
      if (rep.rec_free_valid) begin
        i = int'(rep.rec_free.rec);
        if (int'(rep.rec_free.engine) >= int'(top.num_qr) || i >= int'(depth))
          fail($sformatf("free pulse for engine %0d entry %0d", rep.rec_free.engine, i));
        else if (!busy[rep.rec_free.engine][i])
          fail($sformatf(
               "free pulse for engine %0d entry %0d, which is free", rep.rec_free.engine, i));
        else begin
          if (!last_out[rep.rec_free.engine][i])
            fail($sformatf(
                 {
                   "free pulse for engine %0d entry %0d ",
                   "before its group's last vector left the replay"
                 },
                 rep.rec_free.engine,
                 i
                 ));
          if (!r_written[rep.rec_free.engine][i])
            fail($sformatf(
                 "free pulse for engine %0d entry %0d: the group's R never reached the distributor",
                 rep.rec_free.engine,
                 i
                 ));
          n_free_pulse++;
          free_entry(int'(rep.rec_free.engine), i, now);
        end
      end
      // Contexts freed (kill mask bit falls): their open groups' entries are free.
      for (int c = 0; c < CTX_LIMIT; c++) begin
        if (!(kill_q[c] && !kill[c])) continue;
        for (int e = 0; e < int'(top.num_qr); e++)
        for (int j = 0; j < int'(depth); j++)
        if (busy[e][j] && owner[e][j] == CTX_W'(c)) begin
          n_free_kill++;
          free_entry(e, j, now);
        end
      end
      kill_q = kill;
      // Tile commands.
      for (int e = 0; e < int'(top.num_qr); e++)
      if (top.jm_tb_cmd_valid[e] && top.jm_tb_cmd_ready[e]) begin
        on_tile_cmd(e, top.jm_tb_cmd.hdr, now, kill);
        prev_cmd_t = now;
      end
      all_full = 1'b1;
      for (int e = 0; e < int'(top.num_qr); e++) begin
        if (n_busy[e] == depth) cycles_full[e]++;
        else all_full = 1'b0;
      end
      if (all_full) cycles_all_full++;
    end
  endtask

  // Replay vectors out of the most advanced group of ring r that is still replaying (some of its
  // vectors out, not its last); 0 if none.
  function int unsigned ring_half_replayed(int r);
    int unsigned best;
    best = 0;
    for (int e = 0; e < int'(cfg.num_qr); e++)
    for (int i = 0; i < int'(depth); i++)
    if (busy[e][i] && int'(owner[e][i]) / CTX_PER_RING == r && !last_out[e][i] &&
            rep_out[e][i] > best)
      best = rep_out[e][i];
    return best;
  endfunction

  // Entries in use by the contexts of ring r.
  function int unsigned ring_entries(int r);
    int unsigned n;
    n = 0;
    for (int e = 0; e < int'(cfg.num_qr); e++)
    for (int i = 0; i < int'(depth); i++)
    if (busy[e][i] && int'(owner[e][i]) / CTX_PER_RING == r) n++;
    return n;
  endfunction

  // Every entry free and no R held (call with every ring idle).
  function void check_drained(string when);
    int unsigned n;
    if (!running) return;
    n = 0;
    for (int e = 0; e < int'(cfg.num_qr); e++)
    for (int i = 0; i < int'(depth); i++) begin
      if (busy[e][i] || r_written[e][i]) begin
        if (n == 0)
          fail($sformatf(
               "%s: engine %0d entry %0d still %s (context %0d)",
               when,
               e,
               i,
               busy[e][i] ? "held" : "with R",
               owner[e][i]
               ));
        n++;
      end
    end
    vtm_tb_report::check(n == 0, $sformatf("record entries %s: %0d entries not free", when, n));
  endfunction

  function string figures();
    string s;
    s = $sformatf(
        {
          "REC_DEPTH %0d; %0d entries taken, %0d TILE_Y tiles, %0d replay vectors, ",
          "%0d freed by pulse, %0d with their context; largest in use"
        },
        depth,
        n_alloc,
        n_tile_y,
        n_rep_vec,
        n_free_pulse,
        n_free_kill
    );
    for (int e = 0; e < int'(cfg.num_qr); e++)
    s = {s, $sformatf(" engine %0d: %0d (%0d cycles full)", e, max_busy[e], cycles_full[e])};
    return s;
  endfunction
endclass
