// jm_test_wrr.svh: test jm_wrr, weighted round-robin between rings (chapter "Descriptors and
//   rings", "Weighted round-robin"; chapter "Registers", CTRL.WEIGHT; unit page, "Dispatch";
//   included in the testbench top).
// Function: exact order. Several rings get one job each of single-tile groups (G 4, so every
//   tile is a TILE_H tile that closes its group and needs no record entry), sized to a few
//   turns of the ring's weight plus a remainder, so that rings run out at different times.
//   The tile buffers are held until every job has started, then every model is ready at once
//   (no slot, FIFO or port stalls a tile). The ring order of the tile commands must then be
//   the weighted round-robin of the specification: the ring that has the turn keeps it for
//   WEIGHT tiles (0 counts as 1) while it has tiles, then the turn moves to the next ring in
//   index order that has tiles; the first tile names the first ring. Weight sets: 1 2 3 4;
//   random weights 0 .. 15 on every ring; three rings of weights 0, 15 and 7; all weights 1.
//   The same with random weights 1 .. 15 under random back-pressure from every model (single-tile
//   groups only: every ring's tile can go exactly when any can). Then four rings with weights 1,
//   3, 5, 7 and jobs of every group size under back-pressure: the tiles are checked, the shares
//   only printed (a ring whose tile cannot go gives up its turn, so no share is specified).

// Expected ring of every tile from the first one on; returns the index of the first mismatch
// or -1.
function automatic int wrr_compare(int unsigned log_r[$], int unsigned w[NUM_RINGS],
                                   int unsigned tiles[NUM_RINGS], output int unsigned exp_r);
  int unsigned rem [NUM_RINGS];
  int unsigned c;
  int unsigned cnt;
  for (int r = 0; r < NUM_RINGS; r++) rem[r] = tiles[r];
  exp_r = 0;
  if (log_r.size() == 0) return 0;
  c   = log_r[0];
  cnt = 1;
  if (rem[c] == 0) begin
    exp_r = NUM_RINGS;
    return 0;
  end
  rem[c]--;
  for (int i = 1; i < log_r.size(); i++) begin
    int unsigned wt;
    wt = (w[c] == 0) ? 1 : w[c];
    if (!(cnt < wt && rem[c] > 0)) begin
      int unsigned n;
      n = c;
      for (int k = 1; k <= NUM_RINGS; k++) begin
        n = (c + k) % NUM_RINGS;
        if (rem[n] > 0) break;
      end
      if (rem[n] == 0) begin
        exp_r = NUM_RINGS;
        return i;
      end
      c   = n;
      cnt = 0;
    end
    cnt++;
    rem[c]--;
    if (log_r[i] != c) begin
      exp_r = c;
      return i;
    end
  end
  return -1;
endfunction

task automatic wrr_exact(int unsigned w[NUM_RINGS], bit busy[NUM_RINGS], int unsigned rounds,
                         string what, bit stress = 1'b0);
  int unsigned tiles[NUM_RINGS];
  int unsigned starts;
  int unsigned first;
  int unsigned log_r[$];
  int unsigned exp_r;
  int bad;
  bit ok;
  string seq;
  starts  = sb_n_start;
  tb_hold = 1'b1;
  for (int r = 0; r < NUM_RINGS; r++) begin
    tiles[r] = 0;
    if (!busy[r]) continue;
    reg_ctrl(r, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, w[r], ok);
  end
  for (int r = 0; r < NUM_RINGS; r++) begin
    jm_job_t j;
    int unsigned wt;
    if (!busy[r]) continue;
    wt = (w[r] == 0) ? 1 : w[r];
    tiles[r] = rounds * wt + ($urandom % wt);
    j = rand_job(4);
    j.g = 4;
    j.v = 4 * tiles[r] - ($urandom % 4);
    j.flags = $urandom & 32'h3;
    submit(r, j);
    starts++;
  end
  first = tile_log_ring.size();
  wait_started(-1, starts, 3000, what);
  repeat (20) @(posedge clk);
  rd_ready_pct = stress ? 50 : 100;
  tb_cmd_pct = stress ? 40 : 100;
  st_pct = stress ? 50 : 100;
  tb_hold = 1'b0;
  for (int r = 0; r < NUM_RINGS; r++) if (busy[r]) wait_empty(r, 40000, what);
  wait_quiet(3000, what);
  for (int i = first; i < tile_log_ring.size(); i++) log_r.push_back(tile_log_ring[i]);
  bad = wrr_compare(log_r, w, tiles, exp_r);
  seq = "";
  for (int i = 0; i < log_r.size() && i < 60; i++) seq = {seq, $sformatf("%0d", log_r[i])};
  $display("%s: weights %p, %0d tiles: %s%s", what, w, log_r.size(), seq,
           (log_r.size() > 60) ? "..." : "");
  if (bad >= 0) begin
    sb_err($sformatf("%s: tile %0d from ring %0d, expected ring %0d", what, bad, log_r[bad], exp_r
           ));
  end
endtask

task automatic test_wrr();
  int unsigned w[NUM_RINGS];
  bit busy[NUM_RINGS];
  for (int r = 0; r < NUM_RINGS; r++) ring_setup(r, rand_ring_base(), 4, 1);
  // 1 2 3 4 on the first four rings.
  for (int r = 0; r < NUM_RINGS; r++) begin
    busy[r] = r < 4;
    w[r] = r + 1;
  end
  wrr_exact(w, busy, 3, "weights 1 2 3 4");
  // Random weights on every ring.
  for (int r = 0; r < NUM_RINGS; r++) begin
    busy[r] = 1'b1;
    w[r] = $urandom % 16;
  end
  w[0] = 0;
  w[NUM_RINGS-1] = 15;
  wrr_exact(w, busy, 2, "random weights");
  // Three rings, weights 0, 15, 7 (the lowest ring 0 unused when there are enough rings).
  for (int r = 0; r < NUM_RINGS; r++) begin
    busy[r] = 1'b0;
    w[r] = 1;
  end
  busy[1%NUM_RINGS] = 1'b1;
  w[1%NUM_RINGS] = 0;
  busy[(NUM_RINGS/2)%NUM_RINGS] = 1'b1;
  w[(NUM_RINGS/2)%NUM_RINGS] = 15;
  busy[NUM_RINGS-2+(NUM_RINGS<3)] = 1'b1;
  w[NUM_RINGS-2+(NUM_RINGS<3)] = 7;
  wrr_exact(w, busy, 3, "weights 0 15 7");
  // Plain round-robin.
  for (int r = 0; r < NUM_RINGS; r++) begin
    busy[r] = 1'b1;
    w[r] = 1;
  end
  wrr_exact(w, busy, 4, "weights 1");
  // Random weights under back-pressure: single-tile groups need only a free slot of any engine,
  // so every ring's tile can go exactly when any can, and the order stays exact.
  for (int r = 0; r < NUM_RINGS; r++) begin
    busy[r] = 1'b1;
    w[r] = 1 + ($urandom % 15);
  end
  wrr_exact(w, busy, 4, "random weights, back-pressure", 1'b1);
  test_wrr_shares();
endtask

// Groups of every size under back-pressure: a ring whose TILE_H tile waits for a record entry
// gives its turn to a ring whose TILE_Y tile can go, so the specification fixes no share here.
// Every tile is checked by the scoreboard; the shares are printed for information only.
task automatic test_wrr_shares();
  int unsigned w[NUM_RINGS];
  int unsigned cnt[NUM_RINGS];
  int unsigned first;
  int unsigned nr;
  int unsigned sumw;
  int unsigned total;
  bit ok;
  nr   = (NUM_RINGS < 4) ? NUM_RINGS : 4;
  sumw = 0;
  for (int r = 0; r < nr; r++) begin
    w[r] = 2 * r + 1;
    sumw += w[r];
    reg_ctrl(r, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, w[r], ok);
  end
  rd_ready_pct = 60;
  tb_cmd_pct = 40;
  st_pct = 50;
  first = tile_log_ring.size();
  for (int r = 0; r < nr; r++) begin
    for (int k = 0; k < 3; k++) begin
      jm_job_t j;
      j   = rand_job(4);
      j.v = 20 * w[r] + ($urandom % 20);
      void'(put_job(r, j));
    end
    doorbell(r);
  end
  for (int r = 0; r < nr; r++) wait_empty(r, 100000, "mixed groups");
  for (int r = 0; r < NUM_RINGS; r++) cnt[r] = 0;
  total = 0;
  for (int i = first; i < tile_log_ring.size(); i++) begin
    cnt[tile_log_ring[i]]++;
    total++;
  end
  for (int r = 0; r < nr; r++) begin
    $display("mixed groups (information): ring %0d weight %0d: %0d of %0d tiles", r, w[r], cnt[r],
             total);
  end
endtask
