// rep_test_base: common part of the rotation replay tests: environment, stimulus, draining, the
// checks every test ends with (scoreboard, model agreement, hold and X on the outputs, every
// group freed or dropped by a reset, every vector back or discarded by a reset, something
// compared) and the verdict. A test class extends it and overrides body().
class rep_test_base;
  rep_env env;
  rep_stim stim;
  virtual tb_replay_if vif;
  int unsigned depth;
  int unsigned errors;
  int unsigned n_made;
  int unsigned drain_cycles;
  bit need_early;  // the test must have vectors offered before their record
  bit need_reuse;  // the test must reuse entries that held an earlier record
  string test_name;
  rep_group groups[$];

  function new(virtual tb_replay_if vif, int unsigned depth);
    this.vif = vif;
    this.depth = depth;
    env = new(vif, depth);
    stim = new();
    errors = 0;
    n_made = 0;
    drain_cycles = 5000;
    need_early = 0;
    need_reuse = 1;
    test_name = "";
  endfunction

  function void error(string msg);
    errors++;
    $display("TEST ERROR: %s", msg);
  endfunction

  function int unsigned rand_g();
    case ($urandom % 8)
      0: return Y_PER_TILE + 1;
      1: return 2 * Y_PER_TILE;
      2: return 3 * Y_PER_TILE;  // the specified job's G = 12
      3: return Y_PER_TILE + 1 + $urandom % 60;
      4: return Y_PER_TILE + 1 + $urandom % 200;
      default: return Y_PER_TILE + 1 + $urandom % 16;
    endcase
  endfunction

  function rep_group random_group(string kind);
    int unsigned nr;
    int unsigned nt;
    nr = 1 + $urandom % NR_MAX;
    nt = 1 + $urandom % nr;
    return stim.make(nr, nt, $urandom % 4, rand_g(), kind);
  endfunction

  task send(rep_group g);
    if (g.model_errors != 0) error({g.sprint(), ": reference model: ", g.model_msg});
    env.jm.to_start.push_back(g);
    groups.push_back(g);
    n_made++;
  endtask

  // Input gaps and output pattern of one phase.
  function void knobs(int unsigned rec_gap, int unsigned y_gap, int unsigned ready,
                      int unsigned burst_permille, int unsigned burst_max);
    env.recd.gap_permille = rec_gap;
    env.yd.gap_permille   = y_gap;
    env.mon.ready.set(ready, burst_permille, burst_max);
  endfunction

  function void full_rate();
    knobs(0, 0, 1000, 0, 0);
  endfunction

  // Waits until every group is done; fails when nothing moved for drain_cycles cycles.
  task drain(string phase);
    int unsigned idle;
    int unsigned last;
    idle = 0;
    last = env.recd.n_sent + env.yd.n_sent + env.mon.n_got + env.jm.n_alloc;
    while (env.outstanding() != 0 && idle < drain_cycles) begin
      int unsigned now;
      @(posedge vif.clk);
      now = env.recd.n_sent + env.yd.n_sent + env.mon.n_got + env.jm.n_alloc;
      if (now != last) idle = 0;
      else idle++;
      last = now;
    end
    repeat (4) @(posedge vif.clk);
    if (env.outstanding() != 0) begin
      error($sformatf(
            "%s: %0d items outstanding (%0d groups open or waiting), nothing moved for %0d cycles",
            phase,
            env.outstanding(),
            env.jm.outstanding(),
            idle
            ));
    end
  endtask

  virtual task body();
  endtask

  task run();
    int unsigned n_want_vec;
    env.run();
    @(posedge vif.clk);
    while (!vif.rst_n) @(posedge vif.clk);
    repeat (3) @(posedge vif.clk);
    body();
    env.sb.final_check();
    if (env.mon.hold_errors != 0)
      error($sformatf("output dropped or changed before ready: %0d cycles", env.mon.hold_errors));
    if (env.mon.x_errors != 0) error("X on rep_dist_valid, qr_rep_ready or tb_rep_ready");
    // Every group was freed or dropped by a reset; every vector sent came back or was lost.
    if (env.jm.n_freed + env.jm.n_lost_groups != n_made || n_made == 0) begin
      error($sformatf(
            "%0d groups freed and %0d dropped by resets, of %0d made",
            env.jm.n_freed,
            env.jm.n_lost_groups,
            n_made
            ));
    end
    if (env.sb.n_vec + env.sb.n_lost != env.yd.n_sent || env.sb.n_vec == 0) begin
      error($sformatf(
            "%0d z vectors compared and %0d lost to resets, of %0d y vectors taken",
            env.sb.n_vec,
            env.sb.n_lost,
            env.yd.n_sent
            ));
    end
    // Without resets: exactly the vectors of the tiles the job-manager model dispatched.
    n_want_vec = 0;
    foreach (groups[k]) n_want_vec += groups[k].n_send_vecs();
    if (env.jm.n_lost_groups == 0 && env.sb.n_vec != n_want_vec) begin
      error($sformatf("%0d z vectors compared, %0d sent", env.sb.n_vec, n_want_vec));
    end
    if (need_early && env.yd.n_early == 0)
      error("no y vector was offered before its record (the wait was not exercised)");
    if (need_reuse && env.jm.n_reuse == 0) error("no record entry was reused");
    $display("%s: REC_DEPTH=%0d: %0d groups (%0d cut short), %0d records, %0d z vectors compared",
             test_name, depth, n_made, env.jm.n_aborted, env.recd.n_sent, env.sb.n_vec);
    $display("  %0d entry reuses, %0d vectors offered before their record (%0d of them taken %s",
             env.jm.n_reuse, env.yd.n_early, env.sb.n_taken_early, "before it),");
    $display("  up to %0d groups open, %0d y input stall cycles, %0d record stall cycles,",
             env.jm.max_open_seen, env.yd.stall_cycles, env.recd.stall_cycles);
    if (env.jm.n_lost_groups != 0 || env.sb.n_lost != 0) begin
      $display("  %0d groups and %0d taken vectors discarded by resets", env.jm.n_lost_groups,
               env.sb.n_lost);
    end
    $display("  %0d scoreboard mismatches", env.sb.errors);
    env.sb.summary();
  endtask

  function bit passed();
    return errors == 0 && env.sb.errors == 0;
  endfunction
endclass
