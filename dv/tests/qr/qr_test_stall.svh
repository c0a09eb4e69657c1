// qr_test_stall: random stalls on every output and gaps on the input, tiles of random sizes and
// kinds. Phases, each drained before the next:
//   both       qr_dist_ready and qr_rep_ready high half of the cycles, stalls of up to 60
//              cycles, input gaps;
//   rep_slow   every tile has a direction record and qr_rep_ready is rarely high (stalls of up
//              to 400 cycles): the engine must hold records and stall its input, losing nothing;
//   dist_slow  qr_dist_ready high 10 % of the cycles, records always taken;
//   flicker    both readies toggling at random every cycle, input at full rate.
class qr_test_stall extends qr_test_base;
  string kinds[5];

  function new(virtual tb_qr_if vif, int unsigned mod_max);
    super.new(vif, mod_max);
    kinds = '{"rand", "rand", "gauss", "full", "zero_col"};
  endfunction

  task phase(int unsigned n, int unsigned rec_permille);
    stim.rec_permille = rec_permille;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned pick;
      pick = $urandom % 5;
      send(random_tile(kinds[pick]));
    end
  endtask

  virtual task body();
    drain_cycles = 20000;
    env.drv.gap_permille = 200;
    env.drv.tile_gap_max = 10;
    env.dmon.ready.set(500, 10, 60);
    env.rmon.ready.set(500, 10, 60);
    phase(1200, 500);
    drain("both");
    env.drv.gap_permille = 50;
    env.drv.tile_gap_max = 0;
    env.dmon.ready.set(900, 0, 0);
    env.rmon.ready.set(30, 20, 400);
    phase(300, 1000);
    drain("rep_slow");
    env.dmon.ready.set(100, 5, 100);
    env.rmon.ready.set(1000, 0, 0);
    phase(600, 500);
    drain("dist_slow");
    env.drv.gap_permille = 0;
    env.dmon.ready.set(500, 0, 0);
    env.rmon.ready.set(500, 0, 0);
    phase(1200, 700);
    drain("flicker");
  endtask
endclass
