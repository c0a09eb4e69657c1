// tilebuf_test_perf: latency and interval of the tile buffer, measured in cycles, with every
// element still checked by the scoreboard.
//   latency   single tiles of every size (1 and 4 y vectors) into an idle tile buffer: command
//             first, then the beats at full rate; from the cycle the last beat is presented to
//             the cycle tb_qr_valid rises with the first element. Target (unit contract): 5.
//   stream    back-to-back tiles of one size at full beat rate, output always ready; the mean
//             and largest interval between first-element transfers after the first four tiles.
//             Targets: 4 x 4 with four y vectors (E = 32 elements) occupies E + 1 = 33 cycles
//             (unit contract); every size at most 40 cycles (the QR engine's input interval).
class tilebuf_test_perf extends tilebuf_test_base;
  int unsigned lat_target;
  int unsigned interval_target;

  function new(virtual tb_tilebuf_if vif, int unsigned lanes, int unsigned slots);
    super.new(vif, lanes, slots);
    lat_target = 6;  // unit contract: beat register, write register, then as before
    interval_target = 40;
  endfunction


  task phase_latency();
    int unsigned worst;
    worst = 0;
    env.cmd.cmd_delay_max = 0;
    env.cmd.beat_delay_max = 0;
    env.rd.rate_permille = 1000;
    env.mon.ready_permille = 1000;
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned v = 0; v < 2; v++) begin
          tilebuf_tile t;
          int unsigned lat;
          t = make(nr, nt, v ? Y_PER_TILE : 1, 1'b1, 0, 0, 0);
          send(t);
          drain("latency");
          if (t.accept_cyc > t.last_beat_cyc) begin
            error($sformatf("%s: command after the last beat", t.sprint()));
          end
          lat = int'(t.first_offer_cyc - t.last_beat_cyc);
          if (lat > worst) worst = lat;
          $display("latency %0dx%0d nvec=%0d: %0d cycles, last beat to first element (target %0d)",
                   nr, nt, t.nvec, lat, lat_target);
          if (lat > lat_target) error($sformatf("latency %0d above target %0d", lat, lat_target));
        end
      end
    end
    $display("latency: largest %0d cycles (target %0d)", worst, lat_target);
  endtask

  task stream(int unsigned nr, int unsigned nt, int unsigned nvec, int unsigned n, output real mean,
              output int unsigned largest);
    tilebuf_tile ts[$];
    env.cmd.cmd_delay_max  = 0;
    env.cmd.beat_delay_max = 0;
    env.cmd.alloc_gap_max  = 0;
    env.rd.rate_permille   = 1000;
    env.mon.ready_permille = 1000;
    for (int unsigned k = 0; k < n; k++) begin
      tilebuf_tile t;
      t = make(nr, nt, nvec, 1'($urandom), 0, 0, 0);
      ts.push_back(t);
      send(t);
    end
    drain("stream");
    largest = 0;
    for (int unsigned k = 5; k < n; k++) begin
      int unsigned d;
      d = int'(ts[k].first_xfer_cyc - ts[k-1].first_xfer_cyc);
      if (d > largest) largest = d;
    end
    mean = real'(ts[n-1].first_xfer_cyc - ts[4].first_xfer_cyc) / real'(n - 5);
  endtask

  task phase_stream();
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        real mean;
        int unsigned largest;
        int unsigned e;
        string extra;
        stream(nr, nt, Y_PER_TILE, 40, mean, largest);
        e = nr * nt + Y_PER_TILE * nr;
        extra = "";
        if (nr == NR_MAX && nt == NT_MAX) extra = $sformatf(", mean at most E + 1 = %0d", e + 1);
        $display("interval %0dx%0d nvec=4 (E=%0d): mean %0.2f, largest %0d cycles (target %0d%s)",
                 nr, nt, e, mean, largest, interval_target, extra);
        if (largest > interval_target) begin
          error($sformatf("%0dx%0d: interval %0d above %0d", nr, nt, largest, interval_target));
        end
        if (nr == NR_MAX && nt == NT_MAX && mean > real'(e + 1) + 0.01) begin
          error($sformatf("4x4: mean interval %0.2f above E + 1 = %0d", mean, e + 1));
        end
      end
    end
  endtask

  virtual task body();
    phase_latency();
    phase_stream();
  endtask
endclass
