// wrdma_test_idle: the idle close of an open burst (unit page, packer: the burst closes "after
// IDLE_CLOSE = 16 cycles without an item"; aligner latency one cycle, its input skid buffers;
// an item walks one beat per cycle; latency: close to AWVALID 2 cycles). Jobs of 30 to 120
// vectors offered every cycle, one job at a time, with one tile in four followed by a pause of
// 60 to 150 cycles, memory without back-pressure (B latency 2 .. 10), no status writes. For
// every vector after which no item (vector or status write) comes for more than the bound, the
// burst that carries its last byte must raise AWVALID at most IdleBound cycles after the
// vector's handshake: IDLE_CLOSE, the walk of the vector and of one item ahead of it in the
// input skid (SpanBeats each: 3 beats at 128 bits, 5 at 64), the skid and the intake (2
// cycles) and close to AWVALID (2 cycles): 26 cycles at 128 bits, 30 at 64. Without the idle
// close the burst waits for the next item, after the pause. Requires at least 20 such pauses
// after a vector that is not its job's last (the job's last vector closes its burst at once);
// the longest measured time is printed.
class wrdma_test_idle extends wrdma_test_base;
  localparam int unsigned IdleClose = 16;
  int unsigned span_beats;
  int unsigned idle_bound;

  function new(virtual tb_wrdma_if vif_i, int unsigned axi_dw, int unsigned seed);
    super.new(vif_i, axi_dw, seed);
  endfunction

  virtual function void configure();
    cfg.n_jobs = 12;
    cfg.v_min = 30;
    cfg.v_max = 120;
    cfg.max_active = 1;
    cfg.valid_pct = 100;
    cfg.tile_gap_max = 1;
    cfg.long_gap_pct = 25;
    cfg.long_gap_min = 60;
    cfg.long_gap_max = 150;
    cfg.awready_pct = 100;
    cfg.wready_pct = 100;
    cfg.bvalid_pct = 100;
    cfg.b_lat_min = 2;
    cfg.b_lat_max = 10;
    cfg.status_pct = 0;
    cfg.page_end_pct = 10;
    // The item span of the aligner: 3 beats at 128 bits, 5 at 64 bits (unit page).
    span_beats = (cfg.axi_dw == 128) ? 3 : 5;
    idle_bound = IdleClose + 2 * span_beats + 2 + 2;
  endfunction

  virtual function void check_cover();
    longint unsigned t_items[$];
    wrdma_burst last_b[int unsigned];
    int unsigned n_paused;
    int unsigned n_paused_mid;
    longint unsigned worst;
    longint unsigned t_next;
    longint unsigned d;
    foreach (env.sb.vecs[i]) t_items.push_back(env.sb.vecs[i].t_acc);
    foreach (env.sb.sts[i]) t_items.push_back(env.sb.sts[i].t_acc);
    t_items.sort();
    foreach (env.sb.bursts[i]) begin
      foreach (env.sb.bursts[i].last_vecs[k])
      last_b[env.sb.bursts[i].last_vecs[k].id] = env.sb.bursts[i];
    end
    n_paused = 0;
    n_paused_mid = 0;
    worst = 0;
    foreach (env.sb.vecs[i]) begin
      wrdma_vec v;
      v = env.sb.vecs[i];
      if (v.state != WV_LIVE) continue;
      t_next = 0;
      foreach (t_items[k]) begin
        if (t_items[k] > v.t_acc) begin
          t_next = t_items[k];
          break;
        end
      end
      // Only vectors followed by a pause longer than the bound (or by nothing).
      if (t_next != 0 && t_next <= v.t_acc + idle_bound) continue;
      n_paused++;
      if (!v.job_last) n_paused_mid++;
      if (!last_b.exists(v.id)) begin
        vtm_tb_report::error($sformatf("%s: no burst carries its last byte", v.sprint()));
        continue;
      end
      d = last_b[v.id].t_awv - v.t_acc;
      if (d > worst) worst = d;
      vtm_tb_report::check(d <= idle_bound, $sformatf(
                           "%s: %s raised AWVALID %0d cycles after the handshake, bound %0d",
                           v.sprint(),
                           last_b[v.id].sprint(),
                           d,
                           idle_bound
                           ));
    end
    $display("  idle close: %0d vectors before a pause (%0d not the last of a job), %s %0d, %s %0d",
             n_paused, n_paused_mid, "longest handshake to AWVALID", worst, "bound", idle_bound);
    need(n_paused_mid >= 20, $sformatf(
         "20 pauses after a vector that is not its job's last (%0d)", n_paused_mid));
  endfunction
endclass
