// rep_test_perf: throughput of the rotation replay, measured in cycles with the output always
// ready and every z still compared with the model. Target (the unit's contract): at least one y
// vector per 4 cycles sustained, for every NR x NT. Per size:
//   one group  G = 204 (50 TILE_Y tiles), its record stored before the first vector, vectors
//              offered in every cycle;
//   interleaved  one group per record entry, G = 52 each, every record stored before the first
//              vector, tiles of the groups interleaved at random (entry and generation change
//              from tile to tile).
// Measured at both ports: cycles from the transfer of vector W to that of the last vector,
// divided by the vectors in between (W = 4, the first vectors fill the pipeline); the test
// fails when either exceeds 4.0. The latency of the first vector (input transfer to output
// offer) is printed, it has no target.
class rep_test_perf extends rep_test_base;
  int unsigned target;
  int unsigned warm;
  real worst_in;
  real worst_out;

  function new(virtual tb_replay_if vif, int unsigned depth);
    super.new(vif, depth);
    target = 4;
    warm = 4;
    worst_in = 0.0;
    worst_out = 0.0;
  endfunction

  function real interval(longint unsigned cyc[$]);
    if (cyc.size() < warm + 2) return 1.0e9;
    return real'(cyc[cyc.size()-1] - cyc[warm]) / real'(cyc.size() - 1 - warm);
  endfunction

  task measure(string name, int unsigned nr, int unsigned nt, int unsigned n_groups,
               int unsigned g);
    int unsigned first;
    real in_iv;
    real out_iv;
    longint unsigned lat;
    first = groups.size();
    env.yd.acc_log.delete();
    env.mon.out_log.delete();
    env.jm.hold_dispatch = 1;
    for (int unsigned k = 0; k < n_groups; k++) send(stim.make(nr, nt, k % 4, g, "rand"));
    // Every record in before the first vector.
    for (int unsigned w = 0; w < 2000; w++) begin
      bit all;
      @(posedge vif.clk);
      all = 1;
      for (int unsigned k = first; k < groups.size(); k++) all &= groups[k].rec_sent;
      if (all) break;
    end
    env.jm.hold_dispatch = 0;
    drain(name);
    in_iv = interval(env.yd.acc_log);
    out_iv = interval(env.mon.out_log);
    lat = groups[first].vecs[0].out_xfer_cyc - groups[first].vecs[0].accept_cyc;
    if (in_iv > worst_in) worst_in = in_iv;
    if (out_iv > worst_out) worst_out = out_iv;
    $display(
        "throughput %0dx%0d %s: %0d vectors, %0.3f cycles per vector in, %0.3f out, latency %0d",
        nr, nt, name, env.yd.acc_log.size(), in_iv, out_iv, lat);
    if (env.yd.acc_log.size() != n_groups * (g - Y_PER_TILE)) begin
      error($sformatf(
            "%0dx%0d %s: %0d vectors taken, %0d sent",
            nr,
            nt,
            name,
            env.yd.acc_log.size(),
            n_groups * (g - Y_PER_TILE)
            ));
    end
    if (in_iv > real'(target) || out_iv > real'(target)) begin
      error($sformatf(
            "%0dx%0d %s: %0.3f cycles per vector in, %0.3f out, target %0d",
            nr,
            nt,
            name,
            in_iv,
            out_iv,
            target
            ));
    end
  endtask

  virtual task body();
    need_reuse = 0;
    full_rate();
    env.jm.max_open = depth;
    env.jm.alloc_random = 1;
    env.jm.y_after_rec = 1;
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        measure("one group", nr, nt, 1, Y_PER_TILE + 50 * Y_PER_TILE);
        measure("interleaved", nr, nt, depth, Y_PER_TILE + 12 * Y_PER_TILE);
      end
    end
    $display("throughput: worst %0.3f cycles per vector in, %0.3f out (target %0d)", worst_in,
             worst_out, target);
  endtask
endclass
