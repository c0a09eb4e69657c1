// rep_test_late: records arriving after their y vectors: every record 100 .. 400 cycles after
// allocation while the group's TILE_Y tiles are dispatched at once, so the unit must hold its
// y input until the record is there (the scoreboard's wait check: at most one vector, the one
// in an input register, taken before its record) and then produce the z of that record; one
// phase with one entry open at a time, one with all entries. Reach: vectors offered before
// their record, and input stall cycles.
class rep_test_late extends rep_test_base;
  function new(virtual tb_replay_if vif, int unsigned depth);
    super.new(vif, depth);
  endfunction

  virtual task body();
    need_early = 1;
    env.jm.rec_delay_min = 100;
    env.jm.rec_delay_max = 400;
    env.jm.y_after_rec = 0;
    full_rate();
    env.jm.max_open = 1;
    for (int unsigned k = 0; k < 40; k++) send(random_group(stim.rand_kind()));
    drain("late records, one entry open");
    env.jm.max_open = depth;
    env.jm.alloc_random = 1;
    knobs(0, 50, 800, 0, 0);
    for (int unsigned k = 0; k < 150; k++) send(random_group(stim.rand_kind()));
    drain("late records, every entry open");
    if (env.yd.stall_cycles == 0) error("the y input never waited");
  endtask
endclass
