// tilebuf_test_mixed: TILE_Y tiles (y vectors only, for the rotation replay) mixed with TILE_H
// tiles in random order. Phases, each drained before the next:
//   sizes     every NR x NT with 1 .. 4 y vectors, both kinds, y as one run and as one fetch per
//             vector, aligned and unaligned starts, full beat rate, no stalls;
//   random    random kinds, sizes, alignments, error beats, beats of all slots interleaved,
//             commands before and after their beats, random beat gaps and back-pressure on both
//             ports;
//   y_stall   the replay port ready 10 % of the cycles with stalls of up to 60 cycles, the QR
//             port always ready;
//   qr_stall  the QR port ready 15 % of the cycles, the replay port always ready;
//   late      commands up to 80 cycles after their beats, then beats up to 80 cycles after their
//             commands;
//   stream    back-to-back tiles of both kinds at full beat rate, both ports always ready.
// With resets set, each phase after sizes is cut by resets under traffic (1 .. 8 cycles at a
// random cycle, ten rounds) before it drains, and a last random phase without reset ends the
// test; at least half of the resets must hit tiles in the tile buffer.
// The scoreboard compares every element and every y vector with its model of the slot layout,
// the command order at both outputs and the slot credits. Reach: every size of both kinds, TILE_Y
// tiles offered while an older TILE_H tile streams, stalls on the replay port, every slot used,
// every slot in use at once, beats of different slots interleaved, error tiles of both kinds.
class tilebuf_test_mixed extends tilebuf_test_base;
  bit resets;
  int unsigned n_reset;
  int unsigned n_hit;

  function new(virtual tb_tilebuf_if vif, int unsigned lanes, int unsigned slots, bit resets);
    super.new(vif, lanes, slots);
    this.resets = resets;
    n_reset = 0;
    n_hit = 0;
  endfunction

  function void knobs(int unsigned cmd_delay, int unsigned beat_delay, int unsigned gap,
                      int unsigned rate, int unsigned qr_ready, int unsigned rep_ready,
                      int unsigned rep_burst_permille, int unsigned rep_burst_max);
    env.cmd.cmd_delay_max = cmd_delay;
    env.cmd.beat_delay_max = beat_delay;
    env.cmd.alloc_gap_max = gap;
    env.rd.rate_permille = rate;
    env.mon.ready_permille = qr_ready;
    env.rmon.ready_permille = rep_ready;
    env.rmon.burst_permille = rep_burst_permille;
    env.rmon.burst_max = rep_burst_max;
  endfunction

  function vtm_tile_kind_e rand_kind(int unsigned y_permille);
    return (($urandom % 1000) < y_permille) ? TILE_Y : TILE_H;
  endfunction

  task send_random(int unsigned n, int unsigned err_permille, int unsigned y_permille);
    for (int unsigned k = 0; k < n; k++) send(make_random(err_permille, rand_kind(y_permille)));
  endtask

  // Drains the phase, or with resets set cuts it by reset rounds first.
  task finish(string name, int unsigned n, int unsigned err_permille, int unsigned y_permille);
    if (resets) begin
      for (int unsigned r = 0; r < 10; r++) begin
        int unsigned lost_before;
        send_random(n / 10, err_permille, y_permille);
        repeat (10 + $urandom % 400) @(posedge vif.clk);
        lost_before = env.sb.n_lost + env.cmd.n_lost;
        vif.rst_req_n <= 1'b0;
        repeat (1 + $urandom % 8) @(posedge vif.clk);
        vif.rst_req_n <= 1'b1;
        @(posedge vif.clk);
        n_reset++;
        if (env.sb.n_lost + env.cmd.n_lost > lost_before) n_hit++;
        if (r % 4 == 3) drain({name, " after a reset"});
      end
    end else begin
      send_random(n, err_permille, y_permille);
    end
    drain(name);
  endtask

  task phase_sizes();
    knobs(0, 0, 0, 1000, 1000, 1000, 0, 0);
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned nv = 1; nv <= Y_PER_TILE; nv++) begin
          for (int unsigned form = 0; form < 8; form++) begin
            send(make(nr, nt, nv, form[0], 1 + form[1], 0, 0, form[2] ? TILE_Y : TILE_H));
          end
        end
      end
    end
    drain("sizes");
  endtask

  virtual function void reach();
    bit seen[2][NR_MAX+1][NT_MAX+1][Y_PER_TILE+1];
    int unsigned n_missing;
    int unsigned n_err_y;
    n_missing = 0;
    n_err_y   = 0;
    foreach (seen[a, b, c, d]) seen[a][b][c][d] = 0;
    foreach (env.sb.done[k]) begin
      tilebuf_tile t;
      t = env.sb.done[k];
      seen[t.kind==TILE_Y][t.nr][t.nt][t.nvec] = 1;
      if (t.kind == TILE_Y && t.err) n_err_y++;
    end
    for (int unsigned y = 0; y < 2; y++) begin
      for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
        for (int unsigned nt = 1; nt <= nr; nt++) begin
          for (int unsigned nv = 1; nv <= Y_PER_TILE; nv++) n_missing += !seen[y][nr][nt][nv];
        end
      end
    end
    $display("  reach: %0d TILE_Y tiles offered while an older TILE_H tile streamed,",
             env.sb.n_overlap);
    $display("  %0d replay-port stall cycles, %0d slot free pulses queued behind others,",
             env.rmon.stall_cycles, env.sb.n_free_late);
    $display("  up to %0d of %0d slots in use, %0d beats with two or more slots waiting,",
             env.cmd.max_in_use, slots, env.rd.n_mixed);
    $display("  %0d TILE_Y tiles with an error beat", n_err_y);
    if (resets) $display("  %0d of %0d resets hit tiles in the tile buffer", n_hit, n_reset);
    if (n_missing != 0) error($sformatf("%0d (kind, size) combinations not run", n_missing));
    if (env.sb.n_overlap == 0) error("no TILE_Y tile started while a TILE_H tile streamed");
    if (env.rmon.stall_cycles == 0) error("the replay port never stalled");
    if (env.cmd.max_in_use != slots) error("the slots were never all in use at once");
    if (env.rd.n_mixed == 0) error("beats of different slots never interleaved");
    if (n_err_y == 0) error("no TILE_Y tile with an error beat");
    for (int unsigned s = 0; s < slots; s++) begin
      if (env.cmd.slot_use[s] == 0) error($sformatf("slot %0d was never used", s));
    end
    if (resets && 2 * n_hit < n_reset)
      error($sformatf("only %0d of %0d resets hit traffic", n_hit, n_reset));
  endfunction

  virtual task body();
    drain_cycles = 3000;
    phase_sizes();
    knobs(30, 30, 6, 600, 700, 600, 10, 30);
    finish("random", 2000, 100, 500);
    knobs(10, 10, 2, 900, 1000, 100, 20, 60);
    finish("y_stall", 400, 50, 600);
    knobs(10, 10, 2, 900, 150, 1000, 0, 0);
    finish("qr_stall", 400, 50, 400);
    knobs(80, 0, 20, 800, 900, 900, 0, 0);
    finish("late commands", 300, 50, 500);
    knobs(0, 80, 20, 800, 900, 900, 0, 0);
    finish("late beats", 300, 50, 500);
    knobs(0, 0, 0, 1000, 1000, 1000, 0, 0);
    finish("stream", 600, 0, 500);
    if (resets) begin
      // A last phase without reset.
      resets = 0;
      knobs(20, 20, 3, 700, 800, 700, 10, 30);
      finish("last, no reset", 300, 100, 500);
      resets = 1;
    end
  endtask
endclass
