// rep_jm: the job-manager side of one engine's record entries and tile dispatch, as the fixed
// interfaces of the replay chain describe it. Groups wait in to_start; a group is allocated a
// free record entry (the lowest free one, or a random free one with alloc_random) while fewer
// than max_open groups are open, the entry's generation bit flips, and the group's record is
// handed to the record driver with a release delay of rec_delay_min .. rec_delay_max cycles
// (the QR engine's latency). Every cycle (or after a random gap of up to tile_gap_max cycles)
// one TILE_Y tile of a random open group is dispatched: its vectors go to the y driver, each
// released 0 .. y_delay_max cycles later (never before the previous one); with y_after_rec a
// group's tiles are dispatched only once its record was transferred; hold_dispatch stops
// dispatch. A group's entry is freed 0 .. free_delay_max cycles after its record was
// transferred and every vector it sent has left the unit (the distributor's free pulse); a
// group cut short (abort_permille) sends only a prefix of its TILE_Y tiles, maybe none. A reset
// drops the open groups (counted) and sets every entry free with a random generation bit (the
// unit must not rely on the job manager's reset value of the bit).
class rep_jm;
  virtual tb_replay_if vif;
  rep_rec_driver recd;
  rep_y_driver yd;
  int unsigned depth;
  rep_group to_start[$];
  rep_group open[$];
  bit busy[REC_DEPTH_MAX];
  bit gen[REC_DEPTH_MAX];
  bit written[REC_DEPTH_MAX];  // a record was allocated to the entry since the last reset
  int unsigned entry_use[REC_DEPTH_MAX];
  int unsigned max_open;
  bit alloc_random;
  int unsigned rec_delay_min;
  int unsigned rec_delay_max;
  int unsigned tile_gap_max;
  int unsigned y_delay_max;
  int unsigned free_delay_max;
  int unsigned abort_permille;
  bit y_after_rec;
  bit hold_dispatch;  // no tile is dispatched while set
  longint unsigned next_disp_cyc;
  longint unsigned last_y_release;
  int unsigned n_alloc;
  int unsigned n_freed;
  int unsigned n_aborted;
  int unsigned n_lost_groups;
  int unsigned n_reuse;  // allocations of an entry that held an earlier group's record
  int unsigned max_open_seen;

  function new(virtual tb_replay_if vif, rep_rec_driver recd, rep_y_driver yd, int unsigned depth);
    this.vif = vif;
    this.recd = recd;
    this.yd = yd;
    this.depth = depth;
    max_open = depth;
    alloc_random = 0;
    rec_delay_min = 0;
    rec_delay_max = 0;
    tile_gap_max = 0;
    y_delay_max = 0;
    free_delay_max = 0;
    abort_permille = 0;
    y_after_rec = 0;
    hold_dispatch = 0;
    n_alloc = 0;
    n_freed = 0;
    n_aborted = 0;
    n_lost_groups = 0;
    n_reuse = 0;
    max_open_seen = 0;
    foreach (entry_use[e]) entry_use[e] = 0;
    reset_state();
  endfunction

  function void reset_state();
    foreach (busy[e]) begin
      busy[e] = 0;
      gen[e] = 1'($urandom);
      written[e] = 0;
    end
    open.delete();
    next_disp_cyc  = 0;
    last_y_release = 0;
  endfunction

  function int pick_entry();
    int unsigned free[$];
    for (int unsigned e = 0; e < depth; e++) if (!busy[e]) free.push_back(e);
    if (free.size() == 0) return -1;
    if (alloc_random) return int'(free[$urandom%free.size()]);
    return int'(free[0]);
  endfunction

  function bit complete(rep_group g);
    return g.rec_sent && g.tiles_disp == g.n_send_tiles && g.n_out == g.n_send_vecs();
  endfunction

  function void do_free();
    for (int k = int'(open.size()) - 1; k >= 0; k--) begin
      rep_group g;
      g = open[k];
      if (!g.free_set && complete(g)) begin
        g.free_set = 1;
        g.free_cyc = vif.cyc + (free_delay_max ? $urandom % (free_delay_max + 1) : 0);
      end
      if (g.free_set && g.free_cyc <= vif.cyc) begin
        busy[g.rec] = 0;
        open.delete(k);
        n_freed++;
      end
    end
  endfunction

  function void do_alloc();
    int e;
    rep_group g;
    if (to_start.size() == 0 || open.size() >= max_open) return;
    e = pick_entry();
    if (e < 0) return;
    g = to_start.pop_front();
    busy[e] = 1;
    gen[e] = !gen[e];
    g.prev_written = written[e];
    if (written[e]) n_reuse++;
    written[e] = 1;
    entry_use[e]++;
    g.set_entry(e, gen[e]);
    if (($urandom % 1000) < abort_permille) begin
      g.n_send_tiles = $urandom % g.n_tiles;
      n_aborted++;
    end
    g.rec_release_cyc = vif.cyc + rec_delay_min +
        ((rec_delay_max > rec_delay_min) ? $urandom % (rec_delay_max - rec_delay_min + 1) : 0);
    recd.add(g);
    open.push_back(g);
    n_alloc++;
    if (open.size() > max_open_seen) max_open_seen = open.size();
  endfunction

  function void do_dispatch();
    int unsigned cand[$];
    rep_group g;
    int unsigned k;
    if (vif.cyc < next_disp_cyc || hold_dispatch) return;
    foreach (open[n]) begin
      if (open[n].tiles_disp < open[n].n_send_tiles && (!y_after_rec || open[n].rec_sent))
        cand.push_back(n);
    end
    if (cand.size() == 0) return;
    g = open[cand[$urandom%cand.size()]];
    k = g.tiles_disp;
    for (int unsigned n = 0; n < g.tile_n(k); n++) begin
      rep_vec v;
      longint unsigned rel;
      v   = g.vecs[g.tile_first(k)+n];
      rel = vif.cyc + (y_delay_max ? $urandom % (y_delay_max + 1) : 0);
      if (rel < last_y_release) rel = last_y_release;
      last_y_release = rel;
      v.release_cyc  = rel;
      yd.add(v);
    end
    g.tiles_disp++;
    next_disp_cyc = vif.cyc + 1 + (tile_gap_max ? $urandom % (tile_gap_max + 1) : 0);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        n_lost_groups += open.size();
        reset_state();
        continue;
      end
      do_free();
      do_alloc();
      do_dispatch();
    end
  endtask

  function int unsigned outstanding();
    return to_start.size() + open.size();
  endfunction
endclass
