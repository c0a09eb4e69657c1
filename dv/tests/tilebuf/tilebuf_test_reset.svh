// tilebuf_test_reset: reset under traffic. Rounds of random tiles (random sizes, alignments,
// error beats, interleaved beats of both slots, late commands and beats, output
// back-pressure); in each round the tile buffer is reset for 1 .. 8 cycles at a random cycle,
// with slots filling and draining. The job-manager and read-DMA models restart with both
// credits and no beats in flight; the tiles not drained at the reset are discarded (counted);
// every element transferred before and after the reset is checked by the scoreboard, so a slot
// that keeps stale fill or state across a reset, or a lost credit, fails. A last phase without
// reset, drained, ends the test. Reach: at least half of the resets must have hit a tile.
class tilebuf_test_reset extends tilebuf_test_base;
  int unsigned rounds;

  function new(virtual tb_tilebuf_if vif, int unsigned lanes, int unsigned slots);
    super.new(vif, lanes, slots);
    rounds = 40;
  endfunction

  virtual task body();
    int unsigned n_hit;
    n_hit = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned lost_before;
      env.cmd.cmd_delay_max  = (round % 3 == 0) ? 40 : 5;
      env.cmd.beat_delay_max = (round % 3 == 1) ? 40 : 5;
      env.cmd.alloc_gap_max  = 3;
      env.rd.rate_permille   = (round % 2) ? 500 : 1000;
      env.mon.ready_permille = (round % 2) ? 600 : 1000;
      for (int unsigned k = 0; k < 20; k++) send(make_random(100));
      repeat (10 + $urandom % 400) @(posedge vif.clk);
      lost_before = env.sb.n_lost + env.cmd.n_lost;
      vif.rst_req_n <= 1'b0;
      repeat (1 + $urandom % 8) @(posedge vif.clk);
      vif.rst_req_n <= 1'b1;
      @(posedge vif.clk);
      if (env.sb.n_lost + env.cmd.n_lost > lost_before) n_hit++;
      if (round % 4 < 2) drain("after a reset");
    end
    env.cmd.cmd_delay_max  = 10;
    env.cmd.beat_delay_max = 10;
    env.rd.rate_permille   = 800;
    env.mon.ready_permille = 800;
    for (int unsigned k = 0; k < 300; k++) send(make_random(100));
    drain("last phase, no reset");
    $display("  reach: %0d of %0d resets hit tiles in the tile buffer", n_hit, rounds);
    if (2 * n_hit < rounds) error($sformatf("only %0d of %0d resets hit traffic", n_hit, rounds));
  endtask
endclass
