// qr_test_reset: reset under traffic. Rounds of random tiles (random sizes, kinds, records and
// error flags), half of them with stalls on both outputs and input gaps; in each round the
// engine is reset for 1 .. 8 cycles at a random cycle while tiles are inside it. The tiles not
// complete at the reset are discarded (the scoreboard counts them); every vector and record
// taken before the reset and after it is compared bit for bit, so a tile that leaks across a
// reset or an engine that does not recover fails. A last round without reset, drained, ends the
// test. Reach: at least half of the resets must have hit a tile inside the engine.
class qr_test_reset extends qr_test_base;
  string kinds[5];
  int unsigned rounds;

  function new(virtual tb_qr_if vif, int unsigned mod_max);
    super.new(vif, mod_max);
    kinds  = '{"rand", "gauss", "full", "zero_col", "small"};
    rounds = 40;
  endfunction

  task traffic(bit stalls, int unsigned n);
    if (stalls) begin
      env.drv.gap_permille = 100;
      env.drv.tile_gap_max = 5;
      env.dmon.ready.set(600, 10, 40);
      env.rmon.ready.set(500, 10, 80);
    end else begin
      full_rate();
    end
    for (int unsigned k = 0; k < n; k++) send(random_tile(kinds[$urandom%5]));
  endtask

  virtual task body();
    int unsigned n_hit;
    n_hit = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned lost_before;
      traffic(round % 2 == 1, 20);
      // Reset somewhere inside the round's traffic (20 tiles of at most 32 elements).
      repeat (20 + $urandom % 500) @(posedge vif.clk);
      lost_before = env.sb.n_lost;
      vif.rst_req_n <= 1'b0;
      repeat (1 + $urandom % 8) @(posedge vif.clk);
      vif.rst_req_n <= 1'b1;
      @(posedge vif.clk);
      if (env.sb.n_lost > lost_before) n_hit++;
      // Half of the rounds let the rest of their tiles drain before the next round.
      if (round % 4 < 2) drain("after a reset");
    end
    traffic(0, 200);
    drain("last round, no reset");
    $display("  reach: %0d of %0d resets hit tiles inside the engine", n_hit, rounds);
    if (2 * n_hit < rounds) error($sformatf("only %0d of %0d resets hit traffic", n_hit, rounds));
  endtask
endclass
