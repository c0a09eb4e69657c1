// qr_test_perf: the QR engine's targets, measured in cycles with both outputs always ready and
// every result still compared bit for bit (specification, section "QR engine schedule
// contract"):
//   latency   one tile at a time into an idle engine, every NR x NT with 1 and 4 y vectors:
//             from the cycle the first element is taken to the cycle the first vtm_qr_vec_t is
//             valid; target at most 200 cycles;
//   interval  40 back-to-back tiles of one size with the input valid in every cycle: mean
//             cycles between the first elements of consecutive tiles after the first five;
//             target at most 40 for 4 x 4 with four y vectors (with and without direction
//             records) and for every smaller size (1 and 4 y vectors); the latency of every
//             tile of the stream is held to the same 200 cycles;
//   sustained 4 x 4 tiles with four y vectors offered on a 40-cycle grid for 300 tiles (with
//             and without direction records): every tile's first element must be taken within
//             one period of its grid cycle (the input never falls behind) and every latency is
//             held to 200 cycles; the 4 x 4 back-to-back streams are also 300 tiles long;
//   output    the n vectors of a tile leave on consecutive cycles.
// The figures are printed; a miss fails the test.
class qr_test_perf extends qr_test_base;
  int unsigned lat_target;
  int unsigned interval_target;
  int unsigned worst_lat;

  function new(virtual tb_qr_if vif, int unsigned mod_max);
    super.new(vif, mod_max);
    lat_target = 200;
    interval_target = 40;
    worst_lat = 0;
  endfunction

  function int unsigned latency(qr_tile t);
    return int'(t.out_offer_cyc[0] - t.first_accept_cyc);
  endfunction

  function void check_consecutive(qr_tile t);
    for (int unsigned v = 1; v < t.ny; v++) begin
      if (t.out_xfer_cyc[v] != t.out_xfer_cyc[v-1] + 1) begin
        error($sformatf(
              "%s: vector %0d left %0d cycles after vector %0d",
              t.sprint(),
              v,
              t.out_xfer_cyc[v] - t.out_xfer_cyc[v-1],
              v - 1
              ));
      end
    end
  endfunction

  task phase_latency();
    full_rate();
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned v = 0; v < 2; v++) begin
          qr_tile t;
          int unsigned lat;
          t = stim.make(nr, nt, rand_mod(), v ? Y_PER_TILE : 1, "rand");
          t.hdr.group_last = v ? 1'b0 : 1'b1;
          send(t);
          drain("latency");
          lat = latency(t);
          if (lat > worst_lat) worst_lat = lat;
          $display("latency %0dx%0d ny=%0d: %0d cycles first element in to first vector out %s",
                   nr, nt, t.ny, lat, $sformatf("(target %0d)", lat_target));
          if (lat > lat_target)
            error($sformatf("%s: latency %0d above %0d", t.sprint(), lat, lat_target));
          check_consecutive(t);
        end
      end
    end
    $display("latency: largest %0d cycles, single tiles (target %0d)", worst_lat, lat_target);
  endtask

  task stream(int unsigned nr, int unsigned nt, int unsigned ny, bit rec, int unsigned n,
              output real mean, output int unsigned largest, output int unsigned lat_max);
    qr_tile ts[$];
    full_rate();
    for (int unsigned k = 0; k < n; k++) begin
      qr_tile t;
      t = stim.make(nr, nt, rand_mod(), ny, "rand");
      t.hdr.group_last = !rec;
      ts.push_back(t);
      send(t);
    end
    drain("stream");
    largest = 0;
    lat_max = 0;
    foreach (ts[k]) begin
      if (latency(ts[k]) > lat_max) lat_max = latency(ts[k]);
      check_consecutive(ts[k]);
      if (k >= 5) begin
        int unsigned d;
        d = int'(ts[k].first_accept_cyc - ts[k-1].first_accept_cyc);
        if (d > largest) largest = d;
      end
    end
    mean = real'(ts[n-1].first_accept_cyc - ts[4].first_accept_cyc) / real'(n - 5);
  endtask

  // 4 x 4 tiles with four y vectors on a grid of interval_target cycles.
  task paced(bit rec, int unsigned n);
    qr_tile ts[$];
    int unsigned lag_max;
    int unsigned lat_max;
    full_rate();
    env.drv.tile_period  = interval_target;
    env.drv.grid_started = 0;
    for (int unsigned k = 0; k < n; k++) begin
      qr_tile t;
      t = stim.make(NR_MAX, NT_MAX, rand_mod(), Y_PER_TILE, "rand");
      t.hdr.group_last = !rec;
      ts.push_back(t);
      send(t);
    end
    drain("paced");
    env.drv.tile_period = 0;
    lag_max = 0;
    lat_max = 0;
    foreach (ts[k]) begin
      int unsigned lag;
      lag = int'(ts[k].first_accept_cyc - ts[k].grid_cyc);
      if (lag > lag_max) lag_max = lag;
      if (latency(ts[k]) > lat_max) lat_max = latency(ts[k]);
      check_consecutive(ts[k]);
    end
    $display("sustained 4x4 ny=4 rec=%0d, %0d tiles offered every %0d cycles: %s %0d cycles, %s",
             rec, n, interval_target, "first element taken at most", lag_max,
             $sformatf("latency up to %0d (target %0d)", lat_max, lat_target));
    if (lag_max >= interval_target) begin
      error($sformatf(
            "sustained rec=%0d: first element taken %0d cycles after its grid cycle", rec, lag_max
            ));
    end
    if (lat_max > lat_target) begin
      error($sformatf("sustained rec=%0d: latency %0d above %0d", rec, lat_max, lat_target));
    end
  endtask

  task one_stream(int unsigned nr, int unsigned nt, int unsigned ny, bit rec);
    real mean;
    int unsigned largest;
    int unsigned lat_max;
    stream(nr, nt, ny, rec, (nr == NR_MAX && nt == NT_MAX && ny == Y_PER_TILE) ? 300 : 40, mean,
           largest, lat_max);
    $display("interval %0dx%0d ny=%0d rec=%0d: mean %0.2f cycles, largest %0d (target %0d); %s",
             nr, nt, ny, rec, mean, largest, interval_target,
             $sformatf("latency in the stream up to %0d (target %0d)", lat_max, lat_target));
    if (mean > real'(interval_target) + 0.001) begin
      error($sformatf(
            "%0dx%0d ny=%0d rec=%0d: mean interval %0.2f above %0d",
            nr,
            nt,
            ny,
            rec,
            mean,
            interval_target
            ));
    end
    if (lat_max > lat_target) begin
      error($sformatf(
            "%0dx%0d ny=%0d rec=%0d: latency %0d in a stream above %0d",
            nr,
            nt,
            ny,
            rec,
            lat_max,
            lat_target
            ));
    end
  endtask

  virtual task body();
    drain_cycles = 2000;
    stim.err_permille = 0;
    need_err = 0;
    phase_latency();
    paced(0, 300);
    paced(1, 300);
    one_stream(4, 4, 4, 0);
    one_stream(4, 4, 4, 1);
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        if (nr == NR_MAX && nt == NT_MAX) continue;
        one_stream(nr, nt, Y_PER_TILE, 1'($urandom));
        one_stream(nr, nt, 1, 1'($urandom));
      end
    end
    one_stream(4, 4, 1, 1);
  endtask
endclass
