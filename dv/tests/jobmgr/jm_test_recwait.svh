// jm_test_recwait.svh: test jm_recwait, a light ring among heavy rings whose groups take record
//   entries while the entries are scarce (unit page, "Contract": the round-robin's bound holds
//   unless the ring waits for a record entry; chapter "Descriptors and rings", "Weighted
//   round-robin"; included in the testbench top).
// Function: ring 0 (WEIGHT 1) and the other rings (WEIGHT 15) get two jobs each of groups of
//   G = 5 (a TILE_H tile that opens the group and takes a record entry, then a TILE_Y tile of
//   one vector). The tile model reports each record entry free RecLat cycles late, so the
//   entries, not the slots, are the bottleneck, and ring 0's opening tile waits for an entry
//   again and again between its waits for a turn. Checks against the testbench's own model:
//   every ring dispatches the tiles of its jobs (jm_tiles) exactly once, each checked by the
//   scoreboard, and every job completes; per ring and per stretch in which its tile waits
//   without waiting for a record entry, the tiles of other rings taken on an engine that its
//   next tile could use (counted from the tile commands, the record-free reports and the
//   scoreboard's next tile of the ring) are at most (NUM_RINGS - 1) * 15; from the first cycle
//   in which every ring has tiles until a ring has dispatched all of its tiles, every ring
//   takes at least a quarter of its weighted share (the contract fixes no share while rings
//   wait for record entries: a floor against starvation; the shares are printed). The traffic
//   must be the one the test is for: ring 0's stretches are cut by its record waits at least
//   RecBreaksMin times, and summed across them its counts exceed the bound at least once.

localparam int unsigned RwBound = (NUM_RINGS - 1) * ((1 << WEIGHT_W) - 1);

// Port-level monitor of the dispatcher's wait bound (on while rw_on). At the falling edge of
// cycle c it handles cycle c - 1: the tile taken then (its command is valid for the first time
// in cycle c), the record entries free then (shadow: all free at reset, an opening TILE_H
// command allocates its entry, a record-free report frees it from the next cycle).
bit rw_on;
bit rw_free[NUM_QR][REC_DEPTH];
bit rw_rf_prev;
vtm_rec_free_t rw_rf_q;
logic [NUM_QR-1:0] rw_valid_prev;
int unsigned rw_cnt[NUM_RINGS];  // other tiles in the present stretch
int unsigned rw_sum[NUM_RINGS];  // the same, not restarted by record waits
int unsigned rw_max[NUM_RINGS];
int unsigned rw_sum_max[NUM_RINGS];
int unsigned rw_breaks[NUM_RINGS];  // record waits that cut a stretch with a count above 0
longint rw_rec_cycles[NUM_RINGS];
int unsigned rw_tiles[NUM_RINGS];  // tile commands per ring (first cycle of the command)

function automatic bit rw_any_free();
  for (int e = 0; e < NUM_QR; e++) for (int i = 0; i < REC_DEPTH; i++) if (rw_free[e][i]) return 1;
  return 0;
endfunction

function automatic bit rw_eng_free(int e);
  for (int i = 0; i < REC_DEPTH; i++) if (rw_free[e][i]) return 1;
  return 0;
endfunction

function automatic void rw_clear();
  for (int e = 0; e < NUM_QR; e++) for (int i = 0; i < REC_DEPTH; i++) rw_free[e][i] = 1'b1;
  rw_rf_prev = 1'b0;
  rw_valid_prev = '0;
  for (int r = 0; r < NUM_RINGS; r++) begin
    rw_cnt[r] = 0;
    rw_sum[r] = 0;
    rw_max[r] = 0;
    rw_sum_max[r] = 0;
    rw_breaks[r] = 0;
    rw_rec_cycles[r] = 0;
    rw_tiles[r] = 0;
  end
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    rw_clear();
  end else begin
    int x;
    int e;
    bit opens;
    bit any_free;
    x = -1;
    e = 0;
    opens = 1'b0;
    if ((tb_valid != '0) && (rw_valid_prev == '0)) begin
      x = tb_cmd.hdr.ring;
      for (int i = 0; i < NUM_QR; i++) if (tb_valid[i]) e = i;
      opens = (tb_cmd.hdr.kind == TILE_H) && !tb_cmd.hdr.group_last;
      if (x < NUM_RINGS) rw_tiles[x]++;
    end
    any_free = rw_any_free();
    if (rw_on) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        jm_tile_t t;
        bit usable;
        if (r == x || sb_tiles[r].size() == 0) begin
          rw_cnt[r] = 0;
          rw_sum[r] = 0;
          continue;
        end
        t = sb_tiles[r][0];
        if (t.kind == TILE_H && !t.group_last && !any_free) begin
          rw_rec_cycles[r]++;
          if (rw_cnt[r] != 0) rw_breaks[r]++;
          rw_cnt[r] = 0;
          continue;
        end
        if (x < 0) continue;
        if (t.kind == TILE_Y) usable = (e == int'(sb_grp_eng[sb_job_ctx[t.job_id]]));
        else if (t.group_last) usable = 1'b1;
        else usable = rw_eng_free(e);
        if (usable) begin
          rw_cnt[r]++;
          rw_sum[r]++;
          if (rw_cnt[r] > rw_max[r]) rw_max[r] = rw_cnt[r];
          if (rw_sum[r] > rw_sum_max[r]) rw_sum_max[r] = rw_sum[r];
        end
      end
    end
    // Entries free in cycle c: the allocation of the tile taken in c - 1, the report of c - 1.
    if (opens && tb_cmd.hdr.rec < REC_DEPTH) begin
      if (rw_on && !rw_free[e][tb_cmd.hdr.rec]) begin
        sb_err($sformatf(
               "recwait: entry %0d of engine %0d allocated while the shadow holds it",
               tb_cmd.hdr.rec,
               e
               ));
      end
      rw_free[e][tb_cmd.hdr.rec] = 1'b0;
    end
    if (rw_rf_prev) rw_free[rw_rf_q.engine][rw_rf_q.rec] = 1'b1;
    rw_rf_prev = rec_free_valid;
    rw_rf_q = rec_free;
    rw_valid_prev = tb_valid;
  end
end

task automatic test_recwait();
  localparam int unsigned RecLat = 400;
  localparam int unsigned RecBreaksMin = 10;
  int unsigned w[NUM_RINGS];
  int unsigned exp_tiles[NUM_RINGS];
  int unsigned base_tiles[NUM_RINGS];
  int unsigned win_tiles[NUM_RINGS];
  int unsigned sumw;
  int unsigned win_total;
  longint t0;
  longint t_end;
  bit all_busy;
  sumw = 0;
  for (int r = 0; r < NUM_RINGS; r++) begin
    w[r] = (r == 0) ? 1 : 15;
    sumw += w[r];
    ring_setup(r, rand_ring_base(), 8, w[r]);
    exp_tiles[r] = 0;
  end
  rd_ready_pct = 100;
  tb_cmd_pct = 100;
  st_pct = 100;
  tb_rec_lat = RecLat;
  for (int r = 0; r < NUM_RINGS; r++) base_tiles[r] = rw_tiles[r];
  rw_on = 1'b1;
  // The heavy rings first, two jobs each, then ring 0's two jobs.
  for (int r = NUM_RINGS - 1; r >= 0; r--) begin
    for (int k = 0; k < 2; k++) begin
      jm_job_t j;
      int unsigned nt;
      nt = 1 + ($urandom % NT_MAX);
      j = jm_legal(
          nt,
          nt + ($urandom % (NR_MAX - nt + 1)),
          $urandom % (MOD_MAX_I + 1),
          1 + ($urandom % K_MAX),
          5,
          (r == 0) ? 100 : 5 * (120 + $urandom % 40)
      );
      j.flags = $urandom & 32'h3;
      exp_tiles[r] += jm_tile_count(jm_encode(j));
      void'(put_job(r, j));
    end
    doorbell(r);
  end
  // The window: from the first cycle in which every ring has tiles until a ring has dispatched
  // every tile of its jobs.
  t0 = -1;
  t_end = -1;
  for (int n = 0; n < 300000; n++) begin
    bit one_done;
    @(posedge clk);
    all_busy = 1'b1;
    one_done = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (sb_tiles[r].size() == 0) all_busy = 1'b0;
      if (rw_tiles[r] - base_tiles[r] >= exp_tiles[r]) one_done = 1'b1;
    end
    if (all_busy && t0 < 0) begin
      t0 = cycle;
      for (int r = 0; r < NUM_RINGS; r++) win_tiles[r] = rw_tiles[r];
    end
    if (one_done && t0 >= 0) begin
      t_end = cycle;
      for (int r = 0; r < NUM_RINGS; r++) win_tiles[r] = rw_tiles[r] - win_tiles[r];
      break;
    end
  end
  if (t0 < 0 || t_end < 0) sb_err("recwait: no window in which every ring had tiles");
  for (int r = 0; r < NUM_RINGS; r++) wait_empty(r, 300000, "recwait");
  wait_quiet(20000, "recwait");
  rw_on = 1'b0;
  tb_rec_lat = 0;
  // Tiles per ring against the model.
  for (int r = 0; r < NUM_RINGS; r++) begin
    if (rw_tiles[r] - base_tiles[r] != exp_tiles[r]) begin
      sb_err($sformatf(
             "recwait: ring %0d dispatched %0d tiles, its jobs have %0d",
             r,
             rw_tiles[r] - base_tiles[r],
             exp_tiles[r]
             ));
    end
  end
  // Shares in the window.
  win_total = 0;
  for (int r = 0; r < NUM_RINGS; r++) win_total += win_tiles[r];
  for (int r = 0; r < NUM_RINGS; r++) begin
    $display("recwait: ring %0d weight %0d: %0d of %0d tiles in cycles %0d to %0d (weighted %0d)",
             r, w[r], win_tiles[r], win_total, t0, t_end, win_total * w[r] / sumw);
    if (4 * win_tiles[r] * sumw < win_total * w[r]) begin
      sb_err($sformatf(
             "recwait: ring %0d took %0d of %0d tiles, below a quarter of its share",
             r,
             win_tiles[r],
             win_total
             ));
    end
  end
  // The bound, and the traffic.
  for (int r = 0; r < NUM_RINGS; r++) begin
    $display("%s",
             $sformatf(
                 {"recwait: ring %0d: at most %0d other tiles in a wait (bound %0d), %0d summed ",
                  "across record waits, %0d waits cut by a record wait, %0d record-wait cycles"},
                   r, rw_max[r], RwBound, rw_sum_max[r], rw_breaks[r], rw_rec_cycles[r]));
    if (rw_max[r] > RwBound) begin
      sb_err(
          $sformatf(
          "recwait: ring %0d waited while %0d other tiles took an engine it could use", r, rw_max[r]
          ));
    end
  end
  if (rw_breaks[0] < RecBreaksMin || rw_sum_max[0] <= RwBound) begin
    sb_err($sformatf(
           {
             "recwait: ring 0's waits cut by record waits %0d times (at least %0d), ",
             "summed at most %0d (above %0d expected): not the traffic of the test"
           },
           rw_breaks[0],
           RecBreaksMin,
           rw_sum_max[0],
           RwBound
           ));
  end
endtask
