// rep_test_stall: back-pressure and gaps. Phases, each drained before the next:
//   heavy    output ready 30 % of the cycles with stalls of up to 100 cycles, gaps on both
//            inputs 30 % of the cycles;
//   stopped  output ready held low for 3,000 cycles while groups are allocated and their
//            records and vectors offered: every record offered in that time must be taken
//            before the output starts again (the record port never waits for the output or the
//            y port), then the output is released;
//   flicker  output ready toggling at random every cycle, inputs at full rate;
//   slow_in  output always ready, records and vectors each offered 10 % of the cycles.
class rep_test_stall extends rep_test_base;
  function new(virtual tb_replay_if vif, int unsigned depth);
    super.new(vif, depth);
  endfunction

  task phase(string name, int unsigned n);
    for (int unsigned k = 0; k < n; k++) send(random_group(stim.rand_kind()));
    drain(name);
  endtask

  task phase_stopped();
    longint unsigned stop_end;
    int unsigned first;
    int unsigned n_rec_stop;
    first = groups.size();
    env.jm.rec_delay_max = 100;
    knobs(0, 0, 1000, 0, 0);
    env.mon.ready.hold = 1;
    for (int unsigned k = 0; k < 3 * depth; k++) send(random_group("rand"));
    repeat (3000) @(posedge vif.clk);
    stop_end   = vif.cyc;
    n_rec_stop = 0;
    for (int unsigned k = first; k < groups.size(); k++) begin
      rep_group g;
      g = groups[k];
      if (g.allocated && g.rec_release_cyc + 100 < stop_end) begin
        n_rec_stop++;
        if (!g.rec_sent)
          error($sformatf("%s: record not taken while the output was stopped", g.sprint()));
      end
    end
    $display("  stopped output: %0d records offered, %0d z vectors out, y input %0s", n_rec_stop,
             env.mon.n_got, env.yd.outstanding() ? "waiting" : "idle");
    if (n_rec_stop == 0) error("no record offered while the output was stopped");
    env.mon.ready.hold = 0;
    drain("stopped");
  endtask

  virtual task body();
    env.jm.max_open = depth;
    env.jm.alloc_random = 1;
    env.jm.rec_delay_max = 80;
    env.jm.abort_permille = 30;
    knobs(300, 300, 300, 20, 100);
    phase("heavy", 150);
    phase_stopped();
    env.jm.rec_delay_max = 80;
    knobs(0, 0, 500, 0, 0);
    phase("flicker", 150);
    knobs(900, 900, 1000, 0, 0);
    phase("slow_in", 60);
  endtask
endclass
