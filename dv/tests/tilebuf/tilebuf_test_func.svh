// tilebuf_test_func: functional test of the tile buffer. Phases, each drained before the next:
//   sizes     every NR x NT (1 <= NT <= NR <= 4) with 1 .. 4 y vectors, y as one run and as one
//             fetch per vector, aligned and unaligned starts, at full beat rate, no stalls;
//   random    random sizes, alignments (starts just below 4 KB boundaries too), error beats,
//             interleaved beats of both slots, commands before and after their beats, random
//             beat gaps and output back-pressure;
//   late      commands up to 80 cycles after their beats; then beats up to 80 cycles after
//             their commands;
//   pressure  output ready 15 % of the cycles, beats at 30 % of the cycles;
//   errors    half of the bursts carry error beats;
//   stream    back-to-back tiles at full beat rate with the output always ready.
// Passes when the scoreboard saw every element as specified, no handshake or credit error
// occurred and the stimulus reached what it is meant to reach (every size, both fetch forms,
// both slots, unaligned beats, split bursts, error tiles, beats of both slots interleaved, beats
// before and after their command).
class tilebuf_test_func extends tilebuf_test_base;
  function new(virtual tb_tilebuf_if vif, int unsigned lanes, int unsigned slots);
    super.new(vif, lanes, slots);
  endfunction


  function void knobs(int unsigned cmd_delay, int unsigned beat_delay, int unsigned gap,
                      int unsigned rate, int unsigned ready);
    env.cmd.cmd_delay_max  = cmd_delay;
    env.cmd.beat_delay_max = beat_delay;
    env.cmd.alloc_gap_max  = gap;
    env.rd.rate_permille   = rate;
    env.mon.ready_permille = ready;
  endfunction

  task phase_sizes();
    knobs(0, 0, 0, 1000, 1000);
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned nv = 1; nv <= Y_PER_TILE; nv++) begin
          for (int unsigned form = 0; form < 4; form++) begin
            send(make(nr, nt, nv, form[0], 1 + form[1], 0, 0));
          end
        end
      end
    end
    drain("sizes");
  endtask

  task phase_random(int unsigned n);
    knobs(30, 30, 6, 600, 700);
    for (int unsigned k = 0; k < n; k++) send(make_random(100));
    drain("random");
  endtask

  task phase_late(int unsigned n);
    knobs(80, 0, 20, 800, 900);
    for (int unsigned k = 0; k < n; k++) send(make_random(50));
    drain("late commands");
    knobs(0, 80, 20, 800, 900);
    for (int unsigned k = 0; k < n; k++) send(make_random(50));
    drain("late beats");
  endtask

  task phase_pressure(int unsigned n);
    knobs(10, 10, 3, 300, 150);
    for (int unsigned k = 0; k < n; k++) send(make_random(50));
    drain("pressure");
  endtask

  task phase_errors(int unsigned n);
    knobs(20, 20, 3, 700, 800);
    for (int unsigned k = 0; k < n; k++) send(make_random(500));
    drain("errors");
  endtask

  task phase_stream(int unsigned n);
    knobs(0, 0, 0, 1000, 1000);
    for (int unsigned k = 0; k < n; k++) send(make_random(0));
    drain("stream");
  endtask

  // What the stimulus reached, from the drained tiles.
  function void check_reach();
    bit size_seen[NR_MAX+1][NT_MAX+1][Y_PER_TILE+1];
    int unsigned n_run;
    int unsigned n_split;
    int unsigned n_unal;
    int unsigned n_beats_first;
    int unsigned n_cmd_first;
    int unsigned n_missing;
    n_run = 0;
    n_split = 0;
    n_unal = 0;
    n_beats_first = 0;
    n_cmd_first = 0;
    n_missing = 0;
    foreach (size_seen[a, b, c]) size_seen[a][b][c] = 0;
    foreach (env.sb.done[k]) begin
      tilebuf_tile t;
      t = env.sb.done[k];
      size_seen[t.nr][t.nt][t.nvec] = 1;
      if (t.y_run) n_run++;
      if (t.bursts.size() > t.n_fetches) n_split++;
      if (t.unaligned) n_unal++;
      if (t.accept_cyc > t.last_beat_cyc) n_beats_first++;
      else n_cmd_first++;
    end
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned nv = 1; nv <= Y_PER_TILE; nv++) n_missing += !size_seen[nr][nt][nv];
      end
    end
    $display("  reach: %0d y runs, %0d per-vector y, %0d unaligned, %0d split bursts,", n_run,
             env.sb.n_tiles - n_run, n_unal, n_split);
    $display("  %0d tiles with all beats before the command, %0d with the command first,",
             n_beats_first, n_cmd_first);
    $display("  %0d beats sent while two or more slots had beats waiting", env.rd.n_mixed);
    if (n_missing != 0) error($sformatf("%0d tile sizes not run", n_missing));
    if (n_run == 0 || n_run == env.sb.n_tiles) error("y fetch forms not both run");
    if (n_unal == 0 || n_split == 0) error("no unaligned fetch or no split burst");
    if (n_beats_first == 0 || n_cmd_first == 0) error("beats not both before and after commands");
    if (env.rd.n_mixed == 0) error("beats of different slots never interleaved");
    if (env.sb.n_err_tiles == 0) error("no tile with an error beat");
    for (int unsigned s = 0; s < slots; s++) begin
      if (env.cmd.slot_use[s] == 0) error($sformatf("slot %0d was never used", s));
    end
  endfunction

  virtual task body();
    phase_sizes();
    phase_random(3000);
    phase_late(400);
    phase_pressure(400);
    phase_errors(400);
    phase_stream(600);
    phase_sizes();
    check_reach();
  endtask
endclass
