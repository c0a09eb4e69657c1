// jm_test_starve.svh: test jm_starve, progress of a ring with multi-tile groups beside rings
//   with single-tile groups (chapter "Descriptors and rings", "Weighted round-robin"; unit page,
//   "Dispatch" and "Record entries", deadlock and starvation freedom; included in the testbench
//   top).
// Function: ring 0 (weight 1) gets one job of groups of G = 12 (a TILE_H tile and two TILE_Y
//   tiles per group, the TILE_Y tiles only for their group's engine); the other rings (weight 4
//   each) get jobs of single-tile groups (G = 4, any engine) that keep them backlogged for the
//   whole test. Every engine reads a slot out at most once per 16 cycles (the tile model's
//   out_gap), so the slots are the bottleneck and a freed slot is taken at once by some ring.
//   Ring 0 must complete its 60 tiles while every other ring still has tiles: within twice the
//   time its weighted share gives it (60 tiles, one of every 1 + 4 * (NUM_RINGS - 1) tiles, one
//   tile per 16 / NUM_QR cycles). The dispatcher's progress checker (vtm_job_mgr_disp_chk)
//   bounds each wait as well. Then the other rings' jobs complete; every tile is checked by
//   the scoreboard.

task automatic test_starve();
  int unsigned w[NUM_RINGS];
  int unsigned sumw;
  int unsigned limit;
  int unsigned t0;
  bit ok;
  sumw = 0;
  for (int r = 0; r < NUM_RINGS; r++) begin
    w[r] = (r == 0) ? 1 : 4;
    sumw += w[r];
    ring_setup(r, rand_ring_base(), 8, w[r]);
  end
  rd_ready_pct = 100;
  tb_cmd_pct = 100;
  st_pct = 100;
  tb_out_gap = 16;
  // The other rings first, so that they are backlogged when ring 0's job starts.
  for (int r = 1; r < NUM_RINGS; r++) begin
    for (int k = 0; k < 2; k++) begin
      jm_job_t j;
      j = rand_job(4);
      j.g = 4;
      j.v = 4 * 400;
      j.flags = $urandom & 32'h3;
      void'(put_job(r, j));
    end
    doorbell(r);
  end
  repeat (200) @(posedge clk);
  begin
    jm_job_t j;
    j = rand_job(4);
    j.g = 12;
    j.v = 12 * 20;
    j.flags = $urandom & 32'h3;
    submit(0, j);
  end
  t0 = cycle;
  limit = 2 * 60 * sumw * 16 / NUM_QR;
  wait_empty(0, limit, "starve: ring 0 (G = 12)");
  $display("starve: ring 0's 60 tiles completed in %0d cycles (limit %0d), weights %p", cycle - t0,
           limit, w);
  for (int r = 1; r < NUM_RINGS; r++) begin
    if (ring_stat[r].cons == RING_IDX_W'(sw_prod[r])) begin
      sb_err($sformatf("starve: ring %0d ran out of tiles before ring 0 completed", r));
    end
  end
  for (int r = 1; r < NUM_RINGS; r++) wait_empty(r, 200000, "starve: single-tile rings");
  test_starve_regulated();
  tb_out_gap = 0;
  ok = 1'b1;
endtask

// Ring 0 regulated at 1 % of the bus (BURST 64) with groups of G = 12, 2 x 2; on a build with
// more than two rings ring 1 regulated at RATE 0 with G = 12 (it opens a group and keeps it
// open); the other rings unregulated with single-tile groups, backlogged. In a window of 20,000
// cycles after 3,000 cycles of settling, ring 0 moves at least half of RATE x 20,000 / 65536
// beats minus BURST.
task automatic test_starve_regulated();
  localparam int unsigned Rate0 = 655;
  localparam int unsigned Win = 20000;
  int unsigned w;
  longint b0;
  longint exp_b;
  for (int r = 0; r < NUM_RINGS; r++) begin
    bit ok;
    w = (r == 0) ? 3 : 1 + r % 3;
    reg_ctrl(r, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, w, ok);
  end
  bw_start(0, Rate0, 64, 1'b0);
  if (NUM_RINGS > 2) bw_start(1, 0, 64, 1'b0);
  for (int r = 0; r < NUM_RINGS; r++) begin
    jm_job_t j;
    if (r == 0 || (r == 1 && NUM_RINGS > 2)) begin
      j = jm_legal(2, 2, 1, 1 + ($urandom % K_MAX), 12, (r == 0) ? 1800 : 600);
    end else begin
      j = jm_legal(2, 2, 1, 1 + ($urandom % K_MAX), 4, 4000 * (1 + r % 3));
    end
    j.flags = 32'h0;
    submit(r, j);
  end
  repeat (3000) @(posedge clk);
  b0 = bw_beats[0];
  repeat (Win) @(posedge clk);
  exp_b = longint'(Rate0) * Win / 65536;
  $display("starve (regulated): ring 0 moved %0d beats in %0d cycles, RATE x cycles / 65536 = %0d",
           bw_beats[0] - b0, Win, exp_b);
  if (bw_beats[0] - b0 < exp_b / 2 - 64) begin
    sb_err($sformatf(
           "starve (regulated): ring 0 moved %0d beats in %0d cycles, at least %0d expected",
           bw_beats[0] - b0,
           Win,
           exp_b / 2 - 64
           ));
  end
  bw_stop(0);
  if (NUM_RINGS > 2) bw_stop(1);
  for (int r = 0; r < NUM_RINGS; r++) wait_empty(r, 300000, "starve (regulated): end");
endtask
