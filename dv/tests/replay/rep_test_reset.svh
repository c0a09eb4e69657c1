// rep_test_reset: reset under traffic. Rounds of random groups (random sizes, entries, late
// records, gaps and back-pressure in half of the rounds); in each round the unit is reset for
// 1 .. 8 cycles at a random cycle while vectors are inside it or waiting for their records. The
// job-manager model then restarts with every entry free and random generation bits, so a
// vector after the reset may carry the generation of a record stored before it: the unit must
// wait for the new record. Vectors not out at the reset are discarded (counted); every z before
// and after a reset is compared. A last round without reset, drained, ends the test. Reach: at
// least half of the resets hit vectors or groups in flight.
class rep_test_reset extends rep_test_base;
  int unsigned rounds;

  function new(virtual tb_replay_if vif, int unsigned depth);
    super.new(vif, depth);
    rounds = 40;
  endfunction

  virtual task body();
    int unsigned n_hit;
    need_early = 1;
    n_hit = 0;
    env.jm.max_open = depth;
    env.jm.abort_permille = 50;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned lost_before;
      env.jm.alloc_random  = round[0];
      env.jm.rec_delay_min = 10;
      env.jm.rec_delay_max = (round % 3 == 0) ? 200 : 40;
      if (round % 2 == 1) knobs(100, 100, 600, 10, 40);
      else full_rate();
      for (int unsigned k = 0; k < 8; k++) send(random_group(stim.rand_kind()));
      repeat (20 + $urandom % 600) @(posedge vif.clk);
      lost_before = env.sb.n_lost + env.jm.n_lost_groups;
      vif.rst_req_n <= 1'b0;
      repeat (1 + $urandom % 8) @(posedge vif.clk);
      vif.rst_req_n <= 1'b1;
      @(posedge vif.clk);
      if (env.sb.n_lost + env.jm.n_lost_groups > lost_before) n_hit++;
      if (round % 4 < 2) drain("after a reset");
    end
    env.jm.rec_delay_max = 100;
    full_rate();
    for (int unsigned k = 0; k < 60; k++) send(random_group(stim.rand_kind()));
    drain("last round, no reset");
    $display("  reach: %0d of %0d resets hit groups in flight", n_hit, rounds);
    if (2 * n_hit < rounds) error($sformatf("only %0d of %0d resets hit traffic", n_hit, rounds));
  endtask
endclass
