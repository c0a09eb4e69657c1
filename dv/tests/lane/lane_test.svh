// lane_test: the lane unit test. Phases, each drained before the next:
//   sizes     random NT, constellation, K and SNR on every vector (back-to-back size changes),
//             with corner constructions mixed in, output back-pressure and kills;
//   streams   fixed sizes at several SNRs without back-pressure: LLRs checked and the input
//             interval measured against I = max(K, 4) for sizes that are not DP-bound;
//   corners   zero and tiny diagonal entries, equal-PED constructions, zero z, full-range codes;
//   pressure  random sizes with the output ready 25 % of the cycles and random input gaps;
//   latency   single vectors of several sizes, each alone in the lane, latency against target.
// Passes when every vector came back and matched the model, no credit or hold error occurred,
// the measured intervals meet their targets and no latency exceeded its target.
class lane_test;
  lane_env env;
  virtual tb_lane_if vif;
  int unsigned k_max;
  int unsigned mod_max;
  int unsigned errors;
  int unsigned drain_cycles;

  function new(virtual tb_lane_if vif, int unsigned in_depth, int unsigned k_max,
               int unsigned mod_max);
    this.vif = vif;
    this.k_max = k_max;
    this.mod_max = mod_max;
    env = new(vif, in_depth);
    errors = 0;
    drain_cycles = 200000;
  endfunction

  function void error(string msg);
    errors++;
    $display("TEST ERROR: %s", msg);
  endfunction

  task drain(string phase);
    int unsigned n;
    n = 0;
    while (env.outstanding() != 0 && n < drain_cycles) begin
      @(posedge vif.clk);
      n++;
    end
    if (env.outstanding() != 0) begin
      error($sformatf("%s: %0d vectors not returned after %0d cycles", phase, env.outstanding(), n
            ));
    end
  endtask

  function lane_item random_item(string kind);
    real snr;
    snr = real'(5 * ($urandom % 8));
    return env.stim.make(
        1 + $urandom % NT_MAX, $urandom % (mod_max + 1), 1 + $urandom % k_max, snr, kind
    );
  endfunction

  task phase_sizes(int unsigned n);
    string kinds[7] = '{"snr", "snr", "snr", "zero_diag", "tiny_diag", "threshold", "big"};
    env.mon.ready_permille = 700;
    env.kill.set_permille  = 3;
    env.stim.kill_permille = 20;
    for (int i = 0; i < int'(n); i++) env.drv.to_send.put(random_item(kinds[$urandom%7]));
    drain("sizes");
  endtask

  // Streams one size and returns the mean input interval over the last n - 8 vectors.
  task stream(int unsigned nt, int unsigned modu, int unsigned k, real snr, int unsigned n,
              output real interval);
    lane_item its[$];
    for (int i = 0; i < int'(n); i++) begin
      lane_item it;
      it = env.stim.make(nt, modu, k, snr, "snr");
      its.push_back(it);
      env.drv.to_send.put(it);
    end
    drain("streams");
    interval = real'(its[n-1].sent_cycle - its[8].sent_cycle) / real'(n - 9);
  endtask

  task phase_streams();
    int unsigned sizes[6][3] = '{
        '{4, 2, 10},
        '{4, 3, 16},
        '{3, 2, 12},
        '{2, 1, 4},
        '{4, 0, 8},
        '{1, 0, 1}
    };
    real snrs[3] = '{10.0, 20.0, 30.0};
    env.mon.ready_permille = 1000;
    env.kill.set_permille = 0;
    env.stim.kill_permille = 0;
    env.drv.gap_max = 0;
    foreach (sizes[s]) begin
      if (sizes[s][1] > mod_max || sizes[s][2] > k_max) continue;
      foreach (snrs[q]) begin
        real iv;
        int unsigned target;
        target = (sizes[s][2] < 4) ? 4 : sizes[s][2];
        stream(sizes[s][0], sizes[s][1], sizes[s][2], snrs[q], 40, iv);
        $display("interval NT=%0d mod=%0d K=%0d SNR=%0.0f: %0.2f cycles (target %0d)", sizes[s][0],
                 sizes[s][1], sizes[s][2], snrs[q], iv, target);
        if (iv > real'(target) + 0.01)
          error($sformatf("interval %0.2f above target %0d", iv, target));
      end
    end
  endtask

  task phase_corners(int unsigned n);
    string kinds[6] = '{"zero_diag", "tiny_diag", "zero_all", "threshold", "zero_z", "big"};
    env.mon.ready_permille = 900;
    for (int i = 0; i < int'(n); i++) env.drv.to_send.put(random_item(kinds[i%6]));
    drain("corners");
  endtask

  task phase_pressure(int unsigned n);
    env.mon.ready_permille = 250;
    env.drv.gap_max = 3;
    env.kill.set_permille = 2;
    for (int i = 0; i < int'(n); i++) env.drv.to_send.put(random_item("snr"));
    drain("pressure");
    env.drv.gap_max = 0;
  endtask

  task phase_latency();
    int unsigned sizes[5][3] = '{'{4, 2, 10}, '{4, 3, 16}, '{2, 1, 4}, '{1, 0, 1}, '{3, 2, 2}};
    env.mon.ready_permille = 1000;
    env.kill.set_permille = 0;
    env.stim.kill_permille = 0;
    env.sb.lat_check = 1;
    foreach (sizes[s]) begin
      if (sizes[s][1] > mod_max || sizes[s][2] > k_max) continue;
      for (int i = 0; i < 3; i++) begin
        env.drv.to_send.put(env.stim.make(sizes[s][0], sizes[s][1], sizes[s][2], 20.0, "snr"));
        drain("latency");
      end
    end
    env.sb.lat_check = 0;
    $display("latency: largest %0d cycles", env.sb.worst_lat);
  endtask

  task run();
    env.run();
    @(posedge vif.clk);
    while (!vif.rst_n) @(posedge vif.clk);
    repeat (5) @(posedge vif.clk);
    phase_sizes(200);
    phase_streams();
    phase_corners(120);
    phase_pressure(100);
    phase_latency();
    if (env.drv.credit_error) error("the lane returned more credits than IN_DEPTH");
    if (env.mon.hold_errors != 0) error("output valid or data changed before ready");
    if (env.sb.worst_lat_excess != 0) begin
      error($sformatf("latency above target by up to %0d cycles", env.sb.worst_lat_excess));
    end
    if (env.sb.n_checked != env.drv.n_sent || env.sb.n_checked == 0) begin
      error($sformatf("%0d vectors checked of %0d sent", env.sb.n_checked, env.drv.n_sent));
    end
    $display("lane test: %0d vectors checked, %0d killed, %0d scoreboard errors", env.sb.n_checked,
             env.sb.n_killed, env.sb.errors);
  endtask

  function bit passed();
    return errors == 0 && env.sb.errors == 0;
  endfunction
endclass
