// tilebuf_test_base: common part of the tile-buffer tests: environment, tile making, draining,
// the checks every test ends with (scoreboard, hold and X on the QR and replay ports, credits,
// every tile back or discarded by a reset) and the verdict. A test class extends it and
// overrides body().
class tilebuf_test_base;
  tilebuf_env env;
  virtual tb_tilebuf_if vif;
  int unsigned lanes;
  int unsigned slots;
  int unsigned errors;
  int unsigned next_id;
  int unsigned n_made;
  int unsigned drain_cycles;
  string test_name;  // as run (+TEST=)

  function new(virtual tb_tilebuf_if vif, int unsigned lanes, int unsigned slots);
    this.vif = vif;
    this.lanes = lanes;
    this.slots = slots;
    env = new(vif, lanes, slots);
    errors = 0;
    next_id = 0;
    n_made = 0;
    drain_cycles = 2000;
    test_name = "";
  endfunction


  function void error(string msg);
    errors++;
    $display("TEST ERROR: %s", msg);
  endfunction

  function tilebuf_tile make(int unsigned nr, int unsigned nt, int unsigned nvec, bit y_run,
                             int unsigned align_mode, int unsigned err_permille,
                             int unsigned near_4k_permille, vtm_tile_kind_e kind = TILE_H);
    tilebuf_tile t;
    t = new(next_id, nr, nt, nvec, kind);
    next_id++;
    t.y_run = y_run;
    t.align_mode = align_mode;
    t.err_permille = err_permille;
    t.near_4k_permille = near_4k_permille;
    return t;
  endfunction

  function tilebuf_tile make_random(int unsigned err_permille, vtm_tile_kind_e kind = TILE_H);
    int unsigned nr;
    int unsigned nt;
    nr = 1 + $urandom % NR_MAX;
    nt = 1 + $urandom % nr;
    return make(
        nr, nt, 1 + $urandom % Y_PER_TILE, 1'($urandom), $urandom % 3, err_permille, 150, kind
    );
  endfunction

  task send(tilebuf_tile t);
    env.cmd.to_send.put(t);
    n_made++;
  endtask

  // Waits until every tile is back; fails when nothing moved for drain_cycles cycles.
  task drain(string phase);
    int unsigned idle;
    int unsigned last_out;
    int unsigned last_left;
    idle = 0;
    last_out = env.mon.n_got;
    last_left = env.outstanding();
    while (env.outstanding() != 0 && idle < drain_cycles) begin
      @(posedge vif.clk);
      if (env.mon.n_got != last_out || env.outstanding() != last_left) idle = 0;
      else idle++;
      last_out  = env.mon.n_got;
      last_left = env.outstanding();
    end
    repeat (4) @(posedge vif.clk);
    if (env.outstanding() != 0) begin
      error($sformatf(
            "%s: %0d items still outstanding, nothing moved for %0d cycles",
            phase,
            env.outstanding(),
            idle
            ));
    end
  endtask

  virtual task body();
  endtask

  // Checks of what the stimulus reached that need the scoreboard's end-of-test pass.
  virtual function void reach();
  endfunction

  task run();
    env.run();
    @(posedge vif.clk);
    while (!vif.rst_n) @(posedge vif.clk);
    repeat (3) @(posedge vif.clk);
    body();
    env.sb.final_check();
    reach();
    if (env.mon.hold_errors != 0) begin
      error(
          $sformatf(
          "%0d cycles with an offered element dropped or changed before ready", env.mon.hold_errors
          ));
    end
    if (env.rmon.hold_errors != 0) begin
      error($sformatf(
            "%0d cycles with an offered y vector dropped or changed before ready",
            env.rmon.hold_errors
            ));
    end
    if (env.mon.x_errors != 0) error("X on tb_qr_valid or tb_jm_slot_free");
    if (env.rmon.x_errors != 0) error("X on tb_rep_valid");
    if (env.cmd.credit_error) error("slot free pulse with no slot in use");
    if (env.sb.n_tiles + env.sb.n_lost + env.cmd.n_lost != n_made || n_made == 0 ||
        env.sb.n_elems == 0) begin
      error($sformatf(
            "%0d tiles drained and %0d lost to a reset, of %0d sent",
            env.sb.n_tiles,
            env.sb.n_lost + env.cmd.n_lost,
            n_made
            ));
    end
    if (env.sb.n_order_err != 0) begin
      $display("  %0d of the scoreboard errors: a tile offered before an older tile of the %s",
               env.sb.n_order_err, "other kind");
      $display("  (%0d a TILE_H tile before an older TILE_Y tile, %0d a TILE_Y before a TILE_H)",
               env.sb.n_order_err_h, env.sb.n_order_err - env.sb.n_order_err_h);
    end
    if (env.sb.n_lost + env.cmd.n_lost != 0) begin
      $display("  %0d tiles discarded by resets", env.sb.n_lost + env.cmd.n_lost);
    end
    $display("%s: %0d tiles (%0d with an error beat), %0d elements, %0d beats, %0d slot credits,",
             test_name, env.sb.n_tiles, env.sb.n_err_tiles, env.sb.n_elems, env.rd.n_beats,
             env.sb.n_free);
    if (env.sb.n_tiles_y != 0) begin
      $display("  %0d of the tiles TILE_Y with %0d y vectors", env.sb.n_tiles_y, env.sb.n_vecs);
    end
    begin
      string u;
      u = "";
      for (int unsigned s = 0; s < slots; s++) u = {u, $sformatf(" %0d", env.cmd.slot_use[s])};
      $display("  slots used (0 .. %0d):%s times, %0d scoreboard errors", slots - 1, u,
               env.sb.errors);
    end
  endtask

  function bit passed();
    return errors == 0 && env.sb.errors == 0;
  endfunction
endclass
