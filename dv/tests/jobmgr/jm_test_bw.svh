// jm_test_bw.svh: test jm_bw, per-ring bandwidth regulation (chapter "Registers", ring
//   registers BW_RATE, BW_BURST, BW_LEVEL and "Bandwidth regulation"; unit page, "Bandwidth
//   regulation"; included in the testbench top). A directed smoke test of the token bucket.
// Function: the beats each ring is charged are counted here from the unit's ports, by the
//   register map's rule and independently of the design's cost logic: every fetch command at the
//   fetch port (descriptor, H, y) by its address and length, every tile command taken by a tile
//   buffer by its LLR address and bytes, and one beat for the last tile of a job with status
//   write-back. For a regulated ring the beats observed by any cycle never exceed BURST plus the
//   rates written since regulation started (an item is observed at or after its dispatch, so the
//   bound holds for the dispatch times too), and over a long job the ring gets at least 80 % of
//   its rate. Steps: an unregulated ring's job alone (reference duration); the same job while
//   another ring is regulated at 1/32 beat per cycle (its duration within 10 % plus 100 cycles of
//   the reference: no ring waits for a throttled one; the regulated ring's THROTTLED level is
//   seen, the unregulated ring's never); a rate raised in the middle of a job (the new rate is
//   reached); DRAIN of a throttled ring (its jobs finish, STOPPED); ABORT of a throttled ring at
//   1/65536 beat per cycle (STOPPED within 3000 cycles); regulation off again (BW_LEVEL reads
//   BURST). The scoreboard checks every descriptor, tile, fetch and completion meanwhile.

longint bw_allow[NUM_RINGS];  // BURST plus the rates written since the start, 2^-16 beats
longint bw_beats[NUM_RINGS];  // beats observed since the start
bit bw_on[NUM_RINGS];
bit bw_wb[NUM_RINGS];  // the ring's jobs ask for status write-back
int unsigned bw_rate_now[NUM_RINGS];
longint bw_thr_cycles[NUM_RINGS];

function automatic int unsigned bw_beats_of(addr_t a, int unsigned n);
  int unsigned b;
  b = AXI_DW / 8;
  return (int'(a % b) + n + b - 1) / b;
endfunction

task automatic reg_bw(int r, bit en, int unsigned rate, int unsigned burst, output bit ok);
  @(negedge clk);
  ok = rate <= BW_RATE_MAX && burst >= BW_BURST_MIN && burst < (1 << BW_BURST_W);
  if (ok) begin
    ring_cfg[r].bw_en    = en;
    ring_cfg[r].bw_rate  = BW_RATE_W'(rate);
    ring_cfg[r].bw_burst = BW_BURST_W'(burst);
  end
  @(negedge clk);
endtask

// Accounting at the ports.
always @(posedge clk) begin
  if (rst_n) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (bw_on[r]) bw_allow[r] += longint'(bw_rate_now[r]);
      if (throttled[r]) bw_thr_cycles[r]++;
    end
    if (fetch_valid && fetch_ready && bw_on[fetch.ring]) begin
      bw_beats[fetch.ring] += bw_beats_of(fetch.addr, fetch.nbytes);
    end
    for (int e = 0; e < NUM_QR; e++) begin
      if (tb_valid[e] && tb_ready[e] && bw_on[tb_cmd.hdr.ring]) begin
        bw_beats[tb_cmd.hdr.ring] +=
            bw_beats_of(tb_cmd.hdr.llr_addr, tb_cmd.hdr.nvec * tb_cmd.hdr.llr_bytes) +
            int'(tb_cmd.hdr.job_last && bw_wb[tb_cmd.hdr.ring]);
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      // Two beats of slack: a lower rate reaches the bucket two cycles after the write.
      if (bw_on[r] && (bw_beats[r] << BW_FRAC_W) > bw_allow[r] + (longint'(2) << BW_FRAC_W)) begin
        sb_err(
            $sformatf(
            "ring %0d: %0d beats dispatched, %0d allowed", r, bw_beats[r], bw_allow[r] >> BW_FRAC_W
            ));
        bw_on[r] = 1'b0;
      end
    end
  end
end

task automatic bw_start(int r, int unsigned rate, int unsigned burst, bit wb);
  bit ok;
  reg_bw(r, 1'b1, rate, burst, ok);
  if (!ok) sb_err($sformatf("ring %0d: BW write refused", r));
  bw_rate_now[r] = rate;
  bw_allow[r] = longint'(burst) << BW_FRAC_W;
  bw_beats[r] = 0;
  bw_wb[r] = wb;
  bw_thr_cycles[r] = 0;
  bw_on[r] = 1'b1;
endtask

task automatic bw_stop(int r);
  bit ok;
  bw_on[r] = 1'b0;
  reg_bw(r, 1'b0, 0, ring_cfg[r].bw_burst, ok);
  repeat (4) @(posedge clk);
  if (ring_stat[r].bw_level != (BW_LEVEL_W'(ring_cfg[r].bw_burst) << BW_FRAC_W)) begin
    sb_err($sformatf(
           "ring %0d: BW_LEVEL 0x%08h with regulation off, expected BURST %0d",
           r,
           ring_stat[r].bw_level,
           ring_cfg[r].bw_burst
           ));
  end
endtask

// A job of single-tile groups (every tile a TILE_H that closes its group) of the given tiles.
function automatic jm_job_t bw_job(int unsigned tiles, bit wb);
  jm_job_t j;
  j = jm_legal(4, 4, 1, 1 + ($urandom % K_MAX), 4, 4 * tiles);
  j.flags = wb ? 32'h2 : 32'h0;
  return j;
endfunction

task automatic test_bw();
  bit ok;
  longint t0;
  longint d_ref;
  longint d_reg;
  longint ta;
  longint ba;
  longint need;
  jm_job_t j;
  int unsigned rate;
  int unsigned starts;
  int rb;
  rb = (NUM_RINGS > 1) ? 1 : 0;
  for (int r = 0; r < NUM_RINGS; r++) begin
    bw_on[r] = 1'b0;
    bw_wb[r] = 1'b0;
    bw_rate_now[r] = 0;
  end
  ring_setup(0, rand_ring_base(), 8, 1);
  if (rb != 0) ring_setup(rb, rand_ring_base(), 8, 1);
  rd_ready_pct = 100;
  tb_cmd_pct = 100;
  st_pct = 100;
  // Refused writes: a rate above one beat per cycle, a burst below BW_BURST_MIN.
  reg_bw(0, 1'b1, BW_RATE_MAX + 1, BW_BURST_MIN, ok);
  if (ok) sb_err("test: a rate above 1.0 accepted by the register driver");
  reg_bw(0, 1'b1, 100, BW_BURST_MIN - 1, ok);
  if (ok) sb_err("test: a burst below BW_BURST_MIN accepted by the register driver");
  // 1. Reference: the unregulated ring alone.
  if (rb != 0) begin
    t0 = cycle;
    submit(rb, bw_job(40, 1'b0));
    wait_empty(rb, 20000, "bw reference");
    d_ref = cycle - t0;
    $display("bw: reference job on ring %0d alone: %0d cycles", rb, d_ref);
  end
  // 2. Ring 0 regulated at 1/32 beat per cycle, with status write-back, beside the unregulated
  //    ring: no wait for the throttled ring, the regulated ring gets its rate.
  bw_start(0, 32'h0800, 64, 1'b1);
  submit(0, bw_job(30, 1'b1));
  submit(0, bw_job(30, 1'b1));
  if (rb != 0) begin
    repeat (400) @(posedge clk);
    t0 = cycle;
    submit(rb, bw_job(40, 1'b0));
    wait_empty(rb, 20000, "bw beside a regulated ring");
    d_reg = cycle - t0;
    $display("bw: the same job beside regulated ring 0: %0d cycles", d_reg);
    if (d_reg > d_ref + d_ref / 10 + 100) begin
      sb_err($sformatf(
             "ring %0d took %0d cycles beside a throttled ring, %0d alone", rb, d_reg, d_ref));
    end
    if (bw_thr_cycles[rb] != 0) sb_err($sformatf("unregulated ring %0d throttled", rb));
  end
  // Rate over the rest of the first job, after the initial burst is spent.
  while (bw_beats[0] < 128) @(posedge clk);
  ta = cycle;
  ba = bw_beats[0];
  while (ring_stat[0].cons < 1) @(posedge clk);
  need = ((cycle - ta) * 32'h0800) >> BW_FRAC_W;
  $display("bw: ring 0 at 1/32 beat per cycle: %0d beats in %0d cycles (rate %0d), %0d cycles %s",
           bw_beats[0] - ba, cycle - ta, need, bw_thr_cycles[0], "throttled");
  if ((bw_beats[0] - ba) * 10 < need * 8) begin
    sb_err($sformatf(
           "ring 0 got %0d beats in %0d cycles at a rate allowing %0d",
           bw_beats[0] - ba,
           cycle - ta,
           need
           ));
  end
  if (bw_thr_cycles[0] == 0) sb_err("regulated ring 0 never throttled");
  // 3. The rate raised to 1/8 in the middle of the second job.
  reg_bw(0, 1'b1, 32'h2000, 64, ok);
  bw_rate_now[0] = 32'h2000;
  repeat (100) @(posedge clk);
  ta = cycle;
  ba = bw_beats[0];
  wait_empty(0, 100000, "bw raised rate");
  need = ((cycle - ta) * 32'h2000) >> BW_FRAC_W;
  $display("bw: ring 0 at 1/8 beat per cycle: %0d beats in %0d cycles (rate %0d)",
           bw_beats[0] - ba, cycle - ta, need);
  if ((bw_beats[0] - ba) * 10 < need * 8 - 640) begin
    sb_err($sformatf(
           "ring 0 got %0d beats in %0d cycles at a raised rate allowing %0d",
           bw_beats[0] - ba,
           cycle - ta,
           need
           ));
  end
  // 4. DRAIN of a throttled ring: its jobs finish at the regulated rate, then STOPPED. The drain
  //    comes once the job has started (a descriptor not yet fetched stays in the ring) and the
  //    ring is throttled on one of its tiles.
  bw_start(0, 32'h0200, 64, 1'b0);
  starts = sb_ring_starts[0];
  submit(0, bw_job(12, 1'b0));
  wait_started(0, starts + 1, 20000, "bw drain: job start");
  while (!throttled[0]) @(posedge clk);
  reg_ctrl(0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1, ok);
  wait_state(0, RING_STOPPED, 60000, "bw drain of a throttled ring");
  if (ring_stat[0].cons != RING_IDX_W'(sw_prod[0])) sb_err("drained ring left jobs behind");
  // 5. ABORT of a ring throttled at 1/65536 beat per cycle: regulation off (the bucket full),
  //    then on at that rate, so that the descriptor and the first tiles go on the burst.
  reg_ctrl(0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1, ok);
  bw_stop(0);
  bw_start(0, 1, 64, 1'b0);
  j = bw_job(20, 1'b0);
  starts = sb_ring_starts[0];
  submit(0, j);
  wait_started(0, starts + 1, 2000, "bw abort: job start");
  while (!throttled[0]) @(posedge clk);
  repeat (50) @(posedge clk);
  reg_ctrl(0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1, ok);
  wait_state(0, RING_STOPPED, 3000, "bw abort of a throttled ring");
  // 6. Regulation off: the bucket full again, the ring runs as without regulation.
  bw_stop(0);
  reg_ctrl(0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1, ok);
  wait_empty(0, 20000, "bw after regulation off");
  rate = 0;
  for (int r = 0; r < NUM_RINGS; r++) rate += int'(throttled[r]);
  if (rate != 0) sb_err("a ring throttled with regulation off");
endtask
