// top_bw_step_err: single-step and errors on a throttled ring (register chapter, "Bandwidth
// regulation": "DRAIN, ABORT, single-step and errors work on a throttled ring as on any other
// ... In single-step mode a tile needs both the step credit and its tokens"; CTRL,
// "Single-step"; the error rules of the chapter "Descriptors and rings"). Ring 0 is regulated,
// ring 1 is not and runs one long job throughout. Tile commands are counted per ring at the
// job manager's tile-command port, beats at the AXI address handshakes (top_bw_base); a tile's
// cost is computed here from the register map's rule (beats(a, n) of its H, y, LLR bytes and
// the status write), not read from the design.
// 1. Single-step: ring 0 at RATE 0 (BURST 64) in single-step mode (CTRL.STEP_MODE) with a job
//    of G = 4 (one TILE_H tile per four vectors). No tile goes without a STEP although the
//    bucket is full; BW_LEVEL reads BURST minus the descriptor read's cost. Then one STEP per
//    tile while the level pays for it: exactly one tile per STEP, BW_LEVEL falls by exactly
//    the tile's cost, the bus moves at most that many beats. At the first tile the level does
//    not pay for, two STEPs (the second has no effect: one held credit): no tile for 3,000
//    cycles, the ring's THROTTLED counter counts those cycles, ring 1 dispatches meanwhile;
//    then RATE 256 (1/256 beat per cycle): the tile goes when the level reaches its cost (within
//    the time the refill needs, +- 100 cycles), and no second tile follows for 3,000 cycles.
//    STEP_MODE off and regulation off: the job completes as the model predicts.
// 2. Descriptor error: ring 0 at RATE 0 below the threshold of a descriptor read (a small job
//    spent its tokens; BW_LEVEL checked as above), a descriptor that breaks a validation rule
//    and the doorbell: nothing of ring 0 is read for 3,000 cycles; then RATE 256: the ring
//    reads the descriptor and halts as the model predicts (STATE HALTED, ERR_CODE ST_BAD_DESC,
//    ERR_ADDR, CONS, DONE_COUNT, RING_ERR and JOB_ERR: finish_rings). Repaired and enabled
//    again without regulation, the job completes.
// 3. Read error: ring 0 from a full bucket at RATE 1,311 (2 % of the bus), a job of 40
//    vectors whose y read of a vector past what the full bucket pays for answers SLVERR: the
//    ring is throttled before the error (THROTTLED counts) and halts as the model predicts
//    (ST_RD_ERR, ERR_ADDR a failing burst, CONS, DONE_COUNT, interrupts); after the halt ring 0
//    moves no beat for 3,000 cycles. Window removed, enabled again without regulation: the rest
//    completes.
// Ring 1's job completes bit-exact at the end. Test-chip configuration (two rings: one
// throttled, one not); fixed seed.
class top_bw_step_err extends top_bw_base;
  localparam int unsigned Burst = 64;
  localparam int unsigned SlowRate = 256;
  bit [7:0] ctrl0;  // ring 0 CTRL byte 0: ENABLE and STEP_MODE as set

  function new(vtm_env env_i);
    super.new("top_bw_step_err", env_i);
    min_jobs = 5;
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  task set_ctrl(bit [7:0] v);
    ctrl0 = v;
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), ctrl0});
  endtask

  task step();
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), ctrl0 | 8'h10});
  endtask

  // beats(a, n) of the register map: the AXI data beats that n bytes from byte address a occupy.
  function int unsigned nbeats(vtm_addr_t a, int unsigned n);
    int unsigned b;
    b = cfg.beat_bytes();
    return (int'(a % vtm_addr_t'(b)) + n + b - 1) / b;
  endfunction

  // Cost of tile t of a job with G = 4: its H, its y vectors (one run when compact, else one
  // fetch per vector), its LLR bytes and, for the job's last tile, the status write.
  function int unsigned tile_cost(vtm_job j, int unsigned t);
    int unsigned v0;
    int unsigned n;
    int unsigned c;
    v0 = 4 * t;
    n  = (j.count - v0 < 4) ? j.count - v0 : 4;
    c  = nbeats(j.h_base + vtm_addr_t'(t) * vtm_addr_t'(j.h_stride), 4 * j.nr * j.nt);
    if (j.y_stride == 4 * j.nr) begin
      c += nbeats(j.y_base + vtm_addr_t'(v0) * vtm_addr_t'(j.y_stride), 4 * j.nr * n);
    end else begin
      for (int unsigned v = v0; v < v0 + n; v++)
      c += nbeats(j.y_base + vtm_addr_t'(v) * vtm_addr_t'(j.y_stride), 4 * j.nr);
    end
    c += nbeats(j.llr_base + vtm_addr_t'(v0 * j.nt * j.m()), n * j.nt * j.m());
    if (v0 + n == j.count && j.status_wb) c += 1;
    return c;
  endfunction

  task rd_level(output int unsigned whole, output bit [31:0] raw);
    env.regs.rd(env.regs.rreg(0, RR_BW_LEVEL), raw);
    whole = raw >> 16;
  endtask

  task rd_throttled(output bit [31:0] v);
    int unsigned idx;
    idx = CNT_RING_BASE + CNT_RING_STRIDE * 0 + CNT_R_THROTTLED;
    env.regs.rd(REG_CNT0 + 12'(4 * idx), v);
  endtask

  // Waits up to max_cycles for ring 0's tile count to pass n; returns the cycle it did (0: never).
  task wait_tile(longint unsigned n, longint unsigned max_cycles, output longint unsigned at);
    longint unsigned t0;
    t0 = env.ctl.cycle;
    at = 0;
    while (env.ctl.cycle - t0 < max_cycles) begin
      if (tiles[0] > n) begin
        at = env.ctl.cycle;
        return;
      end
      @(env.ctl.cb);
    end
  endtask

  task step_phase();
    vtm_job q[$];
    vtm_job j;
    int unsigned lvl;
    int unsigned exp_lvl;
    int unsigned c;
    int unsigned t;
    int unsigned ntl;
    bit [31:0] raw;
    bit [31:0] th0;
    bit [31:0] th1;
    longint unsigned tb;
    longint unsigned bb;
    longint unsigned t1;
    longint unsigned tw;
    longint unsigned at;
    longint unsigned need;
    bit throttled_seen;
    bw_set(0, 1'b1, 0, Burst);
    set_ctrl(8'h09);
    j   = bw_job(0, 64, 4);
    ntl = (j.count + 3) / 4;
    q.push_back(j);
    tb = tiles[0];
    env.seq.submit(0, q);
    wait_cycles(3000);
    vtm_tb_report::check(tiles[0] == tb, $sformatf(
                         "bw step: %0d tiles of ring 0 without a STEP", tiles[0] - tb));
    exp_lvl = Burst - 64 / cfg.beat_bytes();
    rd_level(lvl, raw);
    vtm_tb_report::check(
        raw == exp_lvl << 16, $sformatf(
        "bw step: BW_LEVEL 0x%08h after the descriptor read, expected 0x%08h", raw, exp_lvl << 16));
    throttled_seen = 1'b0;
    for (t = 0; t < ntl && !throttled_seen; t++) begin
      c  = tile_cost(j, t);
      tb = tiles[0];
      bb = beats[0];
      if (exp_lvl >= c) begin
        step();
        wait_tile(tb, 3000, at);
        wait_cycles(500);
        vtm_tb_report::check(tiles[0] == tb + 1, $sformatf(
                             "bw step: tile %0d (cost %0d, level %0d): %0d tiles after one STEP",
                             t,
                             c,
                             exp_lvl,
                             tiles[0] - tb
                             ));
        exp_lvl -= c;
        rd_level(lvl, raw);
        vtm_tb_report::check(raw == exp_lvl << 16, $sformatf(
                             "bw step: BW_LEVEL 0x%08h after tile %0d (cost %0d), expected 0x%08h",
                             raw,
                             t,
                             c,
                             exp_lvl << 16
                             ));
        vtm_tb_report::check(beats[0] - bb <= c, $sformatf(
                             "bw step: tile %0d (cost %0d) moved %0d beats", t, c, beats[0] - bb));
      end else begin
        throttled_seen = 1'b1;
        vtm_tb_report::info(
            $sformatf(
            "bw step: tile %0d costs %0d beats, the level is %0d: throttled", t, c, exp_lvl));
        rd_throttled(th0);
        t1 = tiles[1];
        step();
        step();
        wait_cycles(3000);
        rd_throttled(th1);
        vtm_tb_report::check(tiles[0] == tb, $sformatf(
                             "bw step: tile %0d (cost %0d) went at level %0d", t, c, exp_lvl));
        vtm_tb_report::check(
            th1 - th0 >= 2900 && th1 - th0 <= 3400, $sformatf(
            "bw step: THROTTLED counted %0d cycles over a 3,000-cycle wait", th1 - th0));
        vtm_tb_report::check(tiles[1] > t1, "bw step: ring 1 dispatched no tile meanwhile");
        // Tokens at 1/256 beat per cycle: the held credit's tile goes when they pay for it.
        need = longint'(c - exp_lvl) * 65536 / SlowRate;
        env.regs.wr(env.regs.rreg(0, RR_BW_RATE), {1'b1, 14'b0, 17'(SlowRate)});
        tw = env.ctl.cycle;
        wait_tile(tb, need + 3000, at);
        vtm_tb_report::info(
            $sformatf(
            "bw step: tile %0d went %0d cycles after the rate write, refill %0d", t, at - tw, need
            ));
        vtm_tb_report::check(at != 0 && at + 100 >= tw + need && at <= tw + need + 100, $sformatf(
                             "bw step: tile %0d went %0d cycles after the rate write (%0d needed)",
                             t,
                             (at == 0) ? -1 : longint'(at - tw),
                             need
                             ));
        wait_cycles(3000);
        vtm_tb_report::check(
            tiles[0] == tb + 1, $sformatf(
            "bw step: %0d tiles on one held credit (two STEPs while throttled)", tiles[0] - tb));
      end
    end
    vtm_tb_report::check(throttled_seen, "bw step: the bucket paid for every tile (test error)");
    // The rest without single-step and without regulation.
    set_ctrl(8'h01);
    bw_set(0, 1'b0, 0, Burst);
    finish_rings(RINGS_LIMIT'(1), 1'b1, 400_000);
  endtask

  // Ring 0 at RATE 0 with its level below a descriptor read's threshold: a small job spends it.
  task spend_phase(string what);
    vtm_job q[$];
    int unsigned lvl;
    bit [31:0] raw;
    longint unsigned b_on;
    int unsigned thr;
    thr = 64 / cfg.beat_bytes() + (cfg.testchip ? 39 : 23);
    bw_set(0, 1'b0, 0, Burst);
    bw_set(0, 1'b1, 0, Burst);
    b_on = beats[0];
    q.push_back(bw_job(0, cfg.testchip ? 12 : 48, 12));
    env.seq.submit(0, q);
    finish_rings(RINGS_LIMIT'(1), 1'b1, 200_000);
    repeat (200) @(env.ctl.cb);
    rd_level(lvl, raw);
    vtm_tb_report::check(
        longint'(raw) == (longint'(Burst) - longint'(beats[0] - b_on)) << 16, $sformatf(
        "bw %s: BW_LEVEL 0x%08h, BURST %0d minus %0d beats moved", what, raw, Burst, beats[0] - b_on
        ));
    vtm_tb_report::check(
        lvl < thr, $sformatf(
        "bw %s: level %0d not below the descriptor threshold %0d (test error)", what, lvl, thr));
  endtask

  task desc_err_phase();
    vtm_job q[$];
    vtm_job j;
    int unsigned idx;
    longint unsigned bw0;
    longint unsigned t1;
    bit [31:0] st;
    spend_phase("desc");
    j = env.seq.new_job();
    j.want_nt = 2;
    j.want_nr = 2;
    j.want_modu = 0;
    j.want_k = 2;
    j.want_g = 4;
    j.want_count = 8;
    j.want_compact = 1'b1;
    j.want_flags = 3;
    env.seq.rand_job(j);
    env.seq.place(j);
    add_job(0, j);
    void'(j.break_rule(1, 1, cfg.k_max, cfg.mod_max));
    idx = env.regs.ring_prod[0];
    q.push_back(j);
    bw0 = beats[0];
    t1  = tiles[1];
    env.seq.submit(0, q);
    wait_cycles(3000);
    vtm_tb_report::check(beats[0] == bw0, $sformatf(
                         "bw desc: ring 0 below the threshold read %0d beats", beats[0] - bw0));
    env.regs.rd(env.regs.rreg(0, RR_STATE), st);
    vtm_tb_report::check(st == RING_RUNNING, $sformatf(
                         "bw desc: ring 0 STATE %0d while its descriptor read waits", st));
    vtm_tb_report::check(tiles[1] > t1, "bw desc: ring 1 dispatched no tile meanwhile");
    env.regs.wr(env.regs.rreg(0, RR_BW_RATE), {1'b1, 14'b0, 17'(SlowRate)});
    // Halts as the model predicts (ST_BAD_DESC at the descriptor's address, CONS at it).
    finish_rings(RINGS_LIMIT'(1), 1'b1, 400_000);
    vtm_tb_report::check(beats[0] - bw0 == 64 / cfg.beat_bytes(), $sformatf(
                         "bw desc: ring 0 moved %0d beats for the bad descriptor, expected %0d",
                         beats[0] - bw0,
                         64 / cfg.beat_bytes()
                         ));
    // Repaired, enabled again without regulation: the job completes.
    bw_set(0, 1'b0, 0, Burst);
    j.clear_overrides();
    env.regs.write_desc(0, idx, j);
    env.regs.ring_enable(0);
    finish_rings(RINGS_LIMIT'(1), 1'b1, 400_000);
  endtask

  task rd_err_phase();
    vtm_job q[$];
    vtm_job j;
    vtm_addr_t a;
    bit [31:0] th0;
    bit [31:0] th1;
    longint unsigned bh;
    int unsigned vec;
    int unsigned paid;
    int unsigned lvl;
    int unsigned t;
    int unsigned acc;
    bw_set(0, 1'b0, 0, Burst);
    bw_set(0, 1'b1, rate_permille(20), Burst);
    j = bw_job(0, 40, 4);
    // The first tile whose cost the full bucket (less the descriptor read) no longer covers.
    acc = 64 / cfg.beat_bytes();
    paid = 0;
    for (t = 0; t < (j.count + 3) / 4; t++) begin
      acc += tile_cost(j, t);
      if (acc > Burst) break;
      paid++;
    end
    vtm_tb_report::check(
        paid + 2 < (j.count + 3) / 4, $sformatf(
        "bw rd: the bucket pays for %0d of %0d tiles (test error)", paid, (j.count + 3) / 4));
    vec = 4 * (paid + 1) + 1;
    a   = j.y_base + vtm_addr_t'(vec) * vtm_addr_t'(j.y_stride);
    env.sb.add_window(a, 1, 1'b0, AXI_RESP_SLVERR);
    vtm_tb_report::info(
        $sformatf(
        "bw rd: y read error at vector %0d (tile %0d; the bucket pays for %0d)", vec, vec / 4, paid
        ));
    rd_throttled(th0);
    q.push_back(j);
    env.seq.submit(0, q);
    finish_rings(RINGS_LIMIT'(1), 1'b1, 400_000);
    rd_throttled(th1);
    vtm_tb_report::check(th1 > th0, "bw rd: ring 0 was never throttled before its read error");
    bh = beats[0];
    wait_cycles(3000);
    vtm_tb_report::check(beats[0] == bh, $sformatf(
                         "bw rd: halted ring 0 moved %0d beats", beats[0] - bh));
    env.sb.clear_windows();
    bw_set(0, 1'b0, 0, Burst);
    env.regs.ring_enable(0);
    finish_rings(RINGS_LIMIT'(1), 1'b1, 400_000);
  endtask

  virtual task body();
    vtm_job q[$];
    start_monitor();
    env.regs.wr(REG_CNT_CTRL, 32'h1);
    bw_ring(0, 8, 1);
    bw_ring(1, 4, 1);
    q.push_back(bw_job(1, cfg.testchip ? 16000 : 40000, 12));
    env.seq.submit(1, q);
    step_phase();
    desc_err_phase();
    rd_err_phase();
    vtm_tb_report::check(tiles[1] > 0, "bw: ring 1 dispatched no tile");
    finish_rings(RINGS_LIMIT'(3), 1'b1, 2_000_000);
    vtm_tb_report::check(stray_beats == 0, $sformatf(
                         "bw: %0d beats outside every ring's memory", stray_beats));
  endtask
endclass
