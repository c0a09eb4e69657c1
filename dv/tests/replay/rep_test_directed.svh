// rep_test_directed: every NR x NT (1 <= NT <= NR <= 4) with G = 5, 8, 12 and 13 (TILE_Y tiles
// of 1, 4, 4 + 4 and 4 + 4 + 1 vectors) and H and y of every stimulus kind in turn (random,
// zero H, zero column, zero row, rank-deficient, identical columns, negative real, tiny, full
// range, extreme codes, mixed y), full rate. Phase one group at a time with the record before
// the vectors; phase with every entry in use and records up to 60 cycles after the vectors.
class rep_test_directed extends rep_test_base;
  function new(virtual tb_replay_if vif, int unsigned depth);
    super.new(vif, depth);
  endfunction

  task phase(string name, int unsigned max_open, bit y_after_rec, int unsigned rec_delay);
    int unsigned gs[4];
    int unsigned n;
    gs = '{Y_PER_TILE + 1, 2 * Y_PER_TILE, 3 * Y_PER_TILE, 3 * Y_PER_TILE + 1};
    n = 0;
    env.jm.max_open = max_open;
    env.jm.y_after_rec = y_after_rec;
    env.jm.rec_delay_min = 0;
    env.jm.rec_delay_max = rec_delay;
    full_rate();
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        foreach (gs[k]) begin
          for (int unsigned r = 0; r < 3; r++) begin
            send(stim.make(nr, nt, n % 4, gs[k], stim.kinds[n%12]));
            n++;
          end
        end
      end
    end
    drain(name);
  endtask

  virtual task body();
    need_early = 1;
    phase("one group at a time, record first", 1, 1, 0);
    phase("all entries, records late", depth, 0, 60);
  endtask
endclass
