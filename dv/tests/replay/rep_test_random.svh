// rep_test_random: random groups (sizes, constellations, stimulus kinds, G from 5 to 204,
// error flags), many entries in flight with their tiles interleaved, entries allocated lowest
// first or at random, records 0 .. 300 cycles after allocation (often after their vectors),
// random gaps on both inputs and random back-pressure on the output, groups cut short.
class rep_test_random extends rep_test_base;
  function new(virtual tb_replay_if vif, int unsigned depth);
    super.new(vif, depth);
  endfunction

  virtual task body();
    need_early = 1;
    for (int unsigned ph = 0; ph < 4; ph++) begin
      env.jm.max_open = depth;
      env.jm.alloc_random = ph[0];
      env.jm.rec_delay_min = 0;
      env.jm.rec_delay_max = ph[1] ? 300 : 40;
      env.jm.tile_gap_max = ph[0] ? 3 : 0;
      env.jm.y_delay_max = ph[1] ? 20 : 0;
      env.jm.free_delay_max = 20;
      env.jm.abort_permille = 50;
      knobs(100, 100, 700, 10, 30);
      for (int unsigned k = 0; k < 120; k++) send(random_group(stim.rand_kind()));
      drain($sformatf("random phase %0d", ph));
    end
  endtask
endclass
