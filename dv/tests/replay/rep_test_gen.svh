// rep_test_gen: reuse of record entries across generations. Few groups open at a time and
// entries allocated lowest first, so the same entries are reused group after group with their
// generation bit flipped; each group has its own H, and its y vectors (generation g+1) are sent
// 20 .. 200 cycles before its record while the entry still holds the record of the previous
// group (generation g): the unit must not use that stale record. Groups cut short (30 %, some
// with no TILE_Y tile at all) leave records that the next generation must not use either.
// Reach: groups whose vectors were offered while their entry held an earlier group's record.
class rep_test_gen extends rep_test_base;
  function new(virtual tb_replay_if vif, int unsigned depth);
    super.new(vif, depth);
  endfunction

  task phase(string name, int unsigned max_open, int unsigned n);
    env.jm.max_open = max_open;
    env.jm.alloc_random = 0;
    env.jm.rec_delay_min = 20;
    env.jm.rec_delay_max = 200;
    env.jm.abort_permille = 300;
    env.jm.free_delay_max = 3;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned nr;
      int unsigned nt;
      // Small groups (G = 5 .. 16) so that entries turn over quickly.
      nr = 1 + $urandom % NR_MAX;
      nt = 1 + $urandom % nr;
      send(stim.make(nr, nt, $urandom % 4, Y_PER_TILE + 1 + $urandom % 12, stim.rand_kind()));
    end
    drain(name);
  endtask

  virtual task body();
    int unsigned n_stale;
    need_early = 1;
    full_rate();
    phase("one group open", 1, 150);
    knobs(50, 50, 800, 5, 20);
    phase("two groups open", 2, 150);
    phase("every entry open", depth, 150);
    n_stale = 0;
    foreach (groups[k]) begin
      if (groups[k].prev_written && groups[k].vecs.size() > 0 &&
          groups[k].vecs[0].offered_early) begin
        n_stale++;
      end
    end
    $display("  reach: %0d groups offered vectors while their entry held an earlier record",
             n_stale);
    if (n_stale < 50) error($sformatf("only %0d groups met a stale record", n_stale));
  endtask
endclass
