// qr_test_base: common part of the QR engine tests: environment, stimulus, draining, the checks
// every test ends with (scoreboard, hold and X on both outputs, every tile and record back or
// discarded by a reset, vectors, records and error tiles seen) and the verdict. A test class
// extends it and overrides body().
class qr_test_base;
  qr_env env;
  qr_stim stim;
  virtual tb_qr_if vif;
  int unsigned mod_max;
  int unsigned errors;
  int unsigned n_made;
  int unsigned n_made_rec;
  int unsigned n_made_err;
  bit need_rec;  // the test must compare at least one direction record
  bit need_err;  // the test must send at least one tile with the error flag
  int unsigned drain_cycles;
  string test_name;

  function new(virtual tb_qr_if vif, int unsigned mod_max);
    this.vif = vif;
    this.mod_max = mod_max;
    env = new(vif);
    stim = new();
    errors = 0;
    n_made = 0;
    n_made_rec = 0;
    n_made_err = 0;
    need_rec = 1;
    need_err = 1;
    drain_cycles = 5000;
    test_name = "";
  endfunction

  function void error(string msg);
    errors++;
    $display("TEST ERROR: %s", msg);
  endfunction

  task send(qr_tile t);
    env.drv.to_send.put(t);
    n_made++;
    if (t.has_rec()) n_made_rec++;
    if (t.err) n_made_err++;
  endtask

  function int unsigned rand_mod();
    return $urandom % (mod_max + 1);
  endfunction

  // One tile of random sizes, constellation and y count, of the given kind.
  function qr_tile random_tile(string kind);
    int unsigned nr;
    int unsigned nt;
    nr = 1 + $urandom % NR_MAX;
    nt = 1 + $urandom % nr;
    return stim.make(nr, nt, rand_mod(), 1 + $urandom % Y_PER_TILE, kind);
  endfunction

  // Outputs at full rate, input without gaps.
  function void full_rate();
    env.drv.gap_permille = 0;
    env.drv.tile_gap_max = 0;
    env.dmon.ready.set(1000, 0, 0);
    env.rmon.ready.set(1000, 0, 0);
  endfunction

  // Waits until every tile is back; fails when nothing moved for drain_cycles cycles.
  task drain(string phase);
    int unsigned idle;
    int unsigned last;
    idle = 0;
    last = env.drv.n_elems + env.dmon.n_got + env.rmon.n_got;
    while (env.outstanding() != 0 && idle < drain_cycles) begin
      @(posedge vif.clk);
      if (env.drv.n_elems + env.dmon.n_got + env.rmon.n_got != last) idle = 0;
      else idle++;
      last = env.drv.n_elems + env.dmon.n_got + env.rmon.n_got;
    end
    repeat (4) @(posedge vif.clk);
    if (env.outstanding() != 0) begin
      error(
          $sformatf(
          "%s: %0d items outstanding, nothing moved for %0d cycles", phase, env.outstanding(), idle
          ));
    end
  endtask

  virtual task body();
  endtask

  task run();
    env.run();
    @(posedge vif.clk);
    while (!vif.rst_n) @(posedge vif.clk);
    repeat (3) @(posedge vif.clk);
    body();
    env.sb.final_check();
    if (env.dmon.hold_errors != 0 || env.rmon.hold_errors != 0) begin
      error($sformatf(
            "output dropped or changed before ready: %0d (qr_dist), %0d (qr_rep) cycles",
            env.dmon.hold_errors,
            env.rmon.hold_errors
            ));
    end
    if (env.dmon.x_errors != 0 || env.rmon.x_errors != 0) error("X on an output valid");
    // Every tile made came back (or was discarded by a reset); something was compared.
    if (env.sb.n_tiles + env.sb.n_lost + env.drv.n_dropped != n_made || n_made == 0 ||
        env.sb.n_vec == 0) begin
      error($sformatf(
            "%0d tiles came back and %0d were lost to a reset, of %0d sent (%0d vectors)",
            env.sb.n_tiles,
            env.sb.n_lost + env.drv.n_dropped,
            n_made,
            env.sb.n_vec
            ));
    end
    if (env.sb.n_rec + env.sb.n_lost_rec + env.drv.n_dropped_rec != n_made_rec) begin
      error($sformatf(
            "%0d direction records came back and %0d were lost to a reset, of %0d expected",
            env.sb.n_rec,
            env.sb.n_lost_rec + env.drv.n_dropped_rec,
            n_made_rec
            ));
    end
    if (need_rec && env.sb.n_rec == 0) error("no direction record was compared");
    if (need_err && n_made_err == 0) error("no tile with the error flag was sent");
    $display("%s: %0d tiles, %0d vectors, %0d direction records compared; %0d input elements,",
             test_name, env.sb.n_tiles, env.sb.n_vec, env.sb.n_rec, env.drv.n_elems);
    if (env.sb.n_lost != 0 || env.drv.n_dropped != 0) begin
      $display(
          "  %0d tiles (%0d of them not yet started) and %0d direction records discarded by %s",
          env.sb.n_lost + env.drv.n_dropped, env.drv.n_dropped,
          env.sb.n_lost_rec + env.drv.n_dropped_rec, "resets");
    end
    $display("  %0d input stall cycles, %0d scoreboard mismatches", env.drv.stall_cycles,
             env.sb.errors);
    env.sb.summary();
  endtask

  function bit passed();
    return errors == 0 && env.sb.errors == 0;
  endfunction
endclass
