// jm_test_ring.svh: tests jm_ring and jm_ring_abort_end (below), the ring state table (chapter
//   "Descriptors and rings", "Ring state machine"; chapter "Registers", ring registers CTRL,
//   PROD, SIZE, STATE, ERR_CODE; included in the testbench top).
// Function: the rows of the state table on ring 0, with the last ring running legal jobs all
//   the time (other rings are not affected), each with the state read back:
//   - after reset every ring reads IDLE with CONS, ERR_CODE, ERR_ADDR and DONE_COUNT 0;
//   - IDLE: CTRL with ENABLE = 0 (alone, with DRAIN, with ABORT) and a doorbell leave it IDLE
//     with no fetch; ENABLE = 1 gives RUNNING and fetches from CONS;
//   - RUNNING: doorbells fetch in ring order across the wrap of the ring;
//   - DRAIN (and ENABLE = 0, which acts as DRAIN) with a job in a context and a validated
//     descriptor in the buffer: DRAINING while the job is held; ENABLE = 1 and DRAIN = 1 in
//     DRAINING have no effect; the job completes, then STOPPED with no JOB_ERR and CONS at the
//     dropped descriptor; STOPPED with ENABLE = 0 stays STOPPED; ENABLE = 1 runs the dropped
//     descriptor and the rest again from CONS;
//   - DRAIN with a descriptor read outstanding: DRAINING until it returns, then STOPPED, the
//     descriptor not started;
//   - ABORT (together with DRAIN = 1 and ENABLE = 0: ABORT wins) with two jobs in contexts and
//     their vectors held in the write DMA: ABORTING, the kill mask bits of the busy contexts
//     set, no further tile of the ring; CTRL writes in ABORTING have no effect; once the
//     vectors retire, STOPPED with ERR_CODE ST_ABORTED, ERR_ADDR unchanged, one JOB_ERR, both
//     jobs completed with ST_ABORTED status words, the mask bits clear; then ENABLE runs the
//     dropped descriptor;
//   - ABORT with no job but a descriptor read outstanding: ABORTING until the read returns,
//     then STOPPED with JOB_ERR;
//   - ABORT from DRAINING;
//   - a bad descriptor while a job runs: RUNNING until the job is done, DRAIN, ABORT and
//     ENABLE = 0 meanwhile have no effect, then HALTED; HALTED with ENABLE = 0 stays HALTED;
//     ENABLE = 1 after the repair runs from CONS;
//   - ABORT, DRAIN and ENABLE = 0 in IDLE, STOPPED and HALTED leave the state unchanged;
//   - errors of active jobs: an H/y read error of the older job (the younger descriptor is
//     dropped), a read error with both jobs in contexts, an LLR write error, a failed status
//     write (the job is counted, ERR_ADDR is the status word address, the later job is
//     discarded) and a read error while DRAINING: each ends HALTED with ST_RD_ERR or ST_WR_ERR,
//     the failing job completes with its error status, CONS stops at a discarded job, and
//     ENABLE runs the ring again from CONS;
//   - SIZE written in STOPPED: CONS and the fetch pointer 0;
//   - a CTRL write without byte 0 (WEIGHT only) has no effect on the state;
//   - single-step: with STEP_MODE 1 no tile goes without a STEP and one per STEP; at most one
//     credit is held (three STEPs while the tile buffers hold the first stepped tile give two
//     tiles); a STEP with no job waiting is held and lets the next job's first tile go;
//     STEP_MODE 0 lets the job run on; a job with descriptor flag 3 waits for STEP writes with
//     STEP_MODE 0.

task automatic ring_ctrl(int r, bit enable, bit drain, bit abort);
  bit ok;
  reg_ctrl(r, enable, drain, abort, 1'b0, 1'b0, 1, ok);
  if (!ok) sb_err($sformatf("ring %0d: CTRL write refused", r));
endtask

// Keeps the background ring busy.
task automatic ring_bg();
  int r;
  r = NUM_RINGS - 1;
  if (r == 0) return;
  if (ring_stat[r].cons == RING_IDX_W'(sw_prod[r])) begin
    for (int k = 0; k < 3; k++) void'(put_job(r, rand_job(24)));
    doorbell(r);
  end
endtask

// The state holds through CTRL writes that the table gives no effect in it (bit 0 ENABLE,
// bit 1 DRAIN, bit 2 ABORT): ENABLE = 0 with or without DRAIN and ABORT in IDLE, STOPPED and
// HALTED, any write in ABORTING.
task automatic ring_no_effect(int r, vtm_ring_state_e s, string what);
  int unsigned w[$];
  if (s == RING_ABORTING) w = '{0, 1, 2, 3, 4, 5, 6, 7};
  else w = '{0, 2, 4, 6};
  foreach (w[i]) begin
    ring_ctrl(r, w[i][0], w[i][1], w[i][2]);
    hold_state(r, s, 8, $sformatf("%s, CTRL %0d", what, w[i]));
  end
endtask

// Tiles of ring r in the tile command log from index `from` on.
function automatic int unsigned ring_tiles_since(int r, int unsigned from);
  int unsigned n;
  n = 0;
  for (int i = from; i < tile_log_ring.size(); i++) if (tile_log_ring[i] == r) n++;
  return n;
endfunction

task automatic ring_step(int r, bit step_mode, bit step);
  bit ok;
  reg_ctrl(r, 1'b1, 1'b0, 1'b0, step_mode, step, 1, ok);
endtask

task automatic ring_expect_tiles(int r, int unsigned from, int unsigned n, int unsigned settle,
                                 string what);
  repeat (settle) @(posedge clk);
  if (ring_tiles_since(r, from) != n) begin
    sb_err($sformatf(
           "%s: %0d tiles of ring %0d, expected %0d", what, ring_tiles_since(r, from), r, n));
  end
endtask

// Single-step (chapter "Registers", CTRL, "Single-step") on ring 0.
task automatic ring_single_step();
  jm_job_t j;
  int unsigned l0;
  int unsigned ntile;
  // STEP_MODE 1: no tile without a STEP, one per STEP.
  ring_step(0, 1'b1, 1'b0);
  j   = rand_job(4);
  j.g = 4;
  j.v = 4 * 8;
  l0  = tile_log_ring.size();
  submit(0, j);
  wait_started(0, sb_ring_starts[0] + 1, 2000, "single-step");
  ring_expect_tiles(0, l0, 0, 200, "STEP_MODE 1, no STEP");
  ring_step(0, 1'b1, 1'b1);
  ring_expect_tiles(0, l0, 1, 100, "STEP_MODE 1, one STEP");
  // One credit at most: the second STEP is held while the first tile waits in the issue
  // register, the third has no effect.
  tb_hold = 1'b1;
  ring_step(0, 1'b1, 1'b1);
  repeat (20) @(posedge clk);
  ring_step(0, 1'b1, 1'b1);
  repeat (20) @(posedge clk);
  ring_step(0, 1'b1, 1'b1);
  repeat (20) @(posedge clk);
  tb_hold = 1'b0;
  ring_expect_tiles(0, l0, 3, 150, "STEP_MODE 1, three STEPs with the tile buffers held");
  // The remaining tiles one STEP each.
  for (int k = 3; k < 8; k++) begin
    ring_step(0, 1'b1, 1'b1);
    ring_expect_tiles(0, l0, k + 1, 60, "STEP_MODE 1, stepping");
  end
  wait_empty(0, 5000, "single-step job");
  // A STEP with no job held as the credit: the next job's first tile goes at once.
  ring_step(0, 1'b1, 1'b1);
  repeat (20) @(posedge clk);
  l0 = tile_log_ring.size();
  submit(0, j);
  ring_expect_tiles(0, l0, 1, 200, "STEP_MODE 1, credit held before the job");
  // STEP_MODE 0: single-step no longer applies, the job runs to its end.
  ring_step(0, 1'b0, 1'b0);
  wait_empty(0, 5000, "STEP_MODE 0");
  ring_expect_tiles(0, l0, 8, 0, "STEP_MODE 0");
  // A STEP with STEP_MODE 0 and no flag-3 job is dropped.
  ring_step(0, 1'b0, 1'b1);
  // Descriptor flag 3 with STEP_MODE 0: the job's tiles wait for STEP writes (STEP_MODE 0).
  j.v = 4 * 3;
  j.flags = 32'hA;
  l0 = tile_log_ring.size();
  submit(0, j);
  ring_expect_tiles(0, l0, 0, 200, "flag 3, no STEP");
  for (int k = 0; k < 3; k++) begin
    ring_step(0, 1'b0, 1'b1);
    ring_expect_tiles(0, l0, k + 1, 60, "flag 3, stepping");
  end
  wait_empty(0, 5000, "flag-3 job");
  wait_quiet(3000, "single-step");
endtask

// Test jm_ring_abort_end: ABORT (with ENABLE = 0) written 0 to 15 cycles (three times each)
// after the outstanding descriptor read of a DRAINING ring was released (its beats then return
// without gaps), so that the writes meet the cycle in which the drain ends. While the state
// reads DRAINING in the cycle of the write, the ABORT row of the state table applies (it comes
// before the row that ends the drain): ABORTING, then STOPPED with ST_ABORTED and JOB_ERR (the
// scoreboard expects ABORTING within 3 cycles). Once the state reads STOPPED the write has no
// effect.
task automatic test_ring_abort_end();
  ring_setup(0, rand_ring_base(), 5, 1);
  // Descriptor beats without gaps: the drain ends at the same cycle after the release in every
  // pass, so that the sweep of write cycles meets it.
  desc_burst = 1'b1;
  for (int it = 0; it < 48; it++) begin
    vtm_ring_state_e s_w;
    int unsigned off;
    int unsigned e0;
    off = it % 16;
    e0 = sb_obs_err_evt[0];
    desc_hold = 1'b1;
    submit(0, rand_job(6));
    repeat (20) @(posedge clk);
    ring_ctrl(0, 1'b1, 1'b1, 1'b0);
    wait_state(0, RING_DRAINING, 4, "ABORT at the end of DRAIN");
    repeat (5) @(posedge clk);
    @(negedge clk);
    desc_hold = 1'b0;
    repeat (off) @(posedge clk);
    ring_ctrl(0, 1'b0, 1'b0, 1'b1);
    s_w = sb_cmd_state[0];
    repeat (10) @(posedge clk);
    wait_state(0, RING_STOPPED, 200, "ABORT at the end of DRAIN");
    $display("ABORT at the end of DRAIN, offset %0d: state %s at the write, %0d JOB_ERR", off,
             jm_state_name(s_w), sb_obs_err_evt[0] - e0);
    wait_quiet(3000, "ABORT at the end of DRAIN");
    ring_ctrl(0, 1'b1, 1'b0, 1'b0);
    wait_empty(0, 20000, "after ABORT at the end of DRAIN");
  end
  desc_burst = 1'b0;
endtask

task automatic test_ring();
  jm_job_t j;
  jm_job_t jobs[$];
  bit ok;
  int unsigned cons0;
  int unsigned dc0;
  int unsigned st0;
  addr_t ea;
  vtm_status_e ec;
  int bg;
  bg = NUM_RINGS - 1;
  // Reset values.
  for (int r = 0; r < NUM_RINGS; r++) begin
    vtm_ring_stat_t want;
    // Everything 0 after reset but the token level: regulation off holds the bucket full at
    // BW_BURST's reset value (register map, BW_LEVEL reset 0x0040_0000).
    want = '0;
    want.bw_level = BW_LEVEL_W'(BW_BURST_RESET) << BW_FRAC_W;
    if (ring_stat[r] != want) begin
      sb_err($sformatf("ring %0d: state after reset %h, expected %h", r, ring_stat[r], want));
    end
  end
  if (kill_mask != '0) sb_err("kill mask not 0 after reset");
  if (bg != 0) ring_setup(bg, rand_ring_base(), 6, 2);
  // IDLE rows.
  reg_base(0, rand_ring_base(), ok);
  reg_size(0, 5, ok);
  sw_prod[0] = 0;
  for (int k = 0; k < 2; k++) void'(put_job(0, rand_job(6)));
  doorbell(0);
  ring_no_effect(0, RING_IDLE, "IDLE");
  reg_ctrl(0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 3, ok, 1'b0);
  hold_state(0, RING_IDLE, 8, "IDLE, CTRL without byte 0");
  ring_ctrl(0, 1'b1, 1'b0, 1'b0);
  wait_empty(0, 5000, "IDLE enable");
  // RUNNING: doorbells across the wrap.
  for (int k = 0; k < 6; k++) begin
    ring_bg();
    for (int i = 0; i < 1 + ($urandom % 4); i++) void'(put_job(0, rand_job(8)));
    doorbell(0);
    wait_empty(0, 20000, "RUNNING doorbells");
  end
  wait_quiet(5000, "RUNNING");

  // DRAIN with a job in a context and a descriptor in the buffer; ENABLE = 0 acts as DRAIN.
  for (int v = 0; v < 2; v++) begin
    string what;
    what = v ? "ENABLE 0 in RUNNING" : "DRAIN";
    ring_bg();
    tb_hold = 1'b1;
    cons0 = ring_stat[0].cons;
    dc0 = ring_stat[0].done_count;
    // The first job has more than one tile: it stays in the tile generator.
    j = rand_job(12);
    j.v = 30;
    void'(put_job(0, j));
    for (int k = 0; k < 2; k++) void'(put_job(0, rand_job(12)));
    doorbell(0);
    wait_started(0, sb_ring_starts[0] + 1, 2000, what);
    repeat (60) @(posedge clk);
    if (!sb_buf_valid[0]) sb_err({what, ": second descriptor not in the buffer"});
    if (v) ring_ctrl(0, 1'b0, 1'b0, 1'b0);
    else ring_ctrl(0, 1'b1, 1'b1, 1'b0);
    wait_state(0, RING_DRAINING, 4, what);
    hold_state(0, RING_DRAINING, 40, {what, ", job held"});
    ring_ctrl(0, 1'b1, 1'b0, 1'b0);
    hold_state(0, RING_DRAINING, 8, {what, ", ENABLE 1"});
    ring_ctrl(0, 1'b1, 1'b1, 1'b0);
    hold_state(0, RING_DRAINING, 8, {what, ", DRAIN again"});
    tb_hold = 1'b0;
    wait_state(0, RING_STOPPED, 20000, what);
    if (ring_stat[0].cons != RING_IDX_W'((cons0 + 1) % 5)
        || ring_stat[0].done_count != dc0 + 1) begin
      sb_err($sformatf(
             "%s: CONS %0d DONE_COUNT %0d, expected %0d %0d",
             what,
             ring_stat[0].cons,
             ring_stat[0].done_count,
             (cons0 + 1) % 5,
             dc0 + 1
             ));
    end
    wait_quiet(3000, what);
    ring_no_effect(0, RING_STOPPED, {what, ", STOPPED"});
    ring_ctrl(0, 1'b1, 1'b0, 1'b0);
    wait_empty(0, 20000, {what, ", restart"});
    wait_quiet(3000, {what, ", restart"});
  end

  // DRAIN with a descriptor read outstanding.
  desc_hold = 1'b1;
  cons0 = ring_stat[0].cons;
  submit(0, rand_job(6));
  repeat (20) @(posedge clk);
  if (!sb_desc_out[0]) sb_err("DRAIN, read outstanding: no descriptor read");
  ring_ctrl(0, 1'b1, 1'b1, 1'b0);
  wait_state(0, RING_DRAINING, 4, "DRAIN, read outstanding");
  hold_state(0, RING_DRAINING, 30, "DRAIN, read outstanding");
  desc_hold = 1'b0;
  wait_state(0, RING_STOPPED, 200, "DRAIN, read outstanding");
  if (ring_stat[0].cons != RING_IDX_W'(cons0)) sb_err("DRAIN, read outstanding: CONS moved");
  wait_quiet(3000, "DRAIN, read outstanding");
  ring_ctrl(0, 1'b1, 1'b0, 1'b0);
  wait_empty(0, 20000, "after DRAIN with a read outstanding");

  // ABORT with two jobs in contexts, vectors held in the write DMA.
  ring_bg();
  wr_hold = 1'b1;
  cons0 = ring_stat[0].cons;
  dc0 = ring_stat[0].done_count;
  ea = ring_stat[0].err_addr;
  jobs.delete();
  for (int k = 0; k < 3; k++) begin
    j = rand_job(40);
    j.v = 24 + ($urandom % 40);
    j.g = 1 + ($urandom % 8);
    j.flags = 32'h3;
    void'(put_job(0, j));
  end
  doorbell(0);
  st0 = sb_ring_starts[0];
  wait_started(0, st0 + 2, 5000, "ABORT");
  repeat (10) @(posedge clk);
  ring_ctrl(0, 1'b0, 1'b1, 1'b1);
  wait_state(0, RING_ABORTING, 4, "ABORT");
  begin
    int unsigned n0;
    repeat (8) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (sb_outst[s] != 0 && !kill_mask[s]) begin
        sb_err($sformatf("ABORT: kill mask bit %0d clear with %0d vectors out", s, sb_outst[s]));
      end
    end
    n0 = sb_n_tiles;
    hold_state(0, RING_ABORTING, 40, "ABORT, vectors held");
    ring_no_effect(0, RING_ABORTING, "ABORTING");
    for (int i = 0; i < tile_log_ring.size(); i++) begin
      if (i >= n0 && tile_log_ring[i] == 0) begin
        sb_err("ABORT: tile of the aborted ring dispatched after the abort");
        break;
      end
    end
  end
  wr_hold = 1'b0;
  wait_state(0, RING_STOPPED, 20000, "ABORT");
  if (ring_stat[0].cons != RING_IDX_W'((cons0 + 2) % 5) || ring_stat[0].done_count != dc0 + 2
      || ring_stat[0].err_code != ST_ABORTED || ring_stat[0].err_addr !== ea) begin
    sb_err($sformatf(
           "ABORT: CONS %0d DONE_COUNT %0d ERR %0d %h, expected %0d %0d 6 %h",
           ring_stat[0].cons,
           ring_stat[0].done_count,
           ring_stat[0].err_code,
           ring_stat[0].err_addr,
           (cons0 + 2) % 5,
           dc0 + 2,
           ea
           ));
  end
  repeat (4) @(posedge clk);
  if (kill_mask[1:0] != 0) sb_err("ABORT: kill mask bits still set in STOPPED");
  wait_quiet(3000, "ABORT");
  ring_no_effect(0, RING_STOPPED, "STOPPED after ABORT");
  ring_ctrl(0, 1'b1, 1'b0, 1'b0);
  wait_empty(0, 20000, "after ABORT");
  wait_quiet(3000, "after ABORT");

  // ABORT with no job and a descriptor read outstanding.
  desc_hold = 1'b1;
  cons0 = ring_stat[0].cons;
  submit(0, rand_job(6));
  repeat (20) @(posedge clk);
  ring_ctrl(0, 1'b1, 1'b0, 1'b1);
  wait_state(0, RING_ABORTING, 4, "ABORT, read outstanding");
  hold_state(0, RING_ABORTING, 30, "ABORT, read outstanding");
  desc_hold = 1'b0;
  wait_state(0, RING_STOPPED, 200, "ABORT, read outstanding");
  if (ring_stat[0].cons != RING_IDX_W'(cons0)) sb_err("ABORT, read outstanding: CONS moved");
  wait_quiet(3000, "ABORT, read outstanding");
  ring_ctrl(0, 1'b1, 1'b0, 1'b0);
  wait_empty(0, 20000, "after ABORT with a read outstanding");

  // ABORT from DRAINING.
  tb_hold = 1'b1;
  cons0   = ring_stat[0].cons;
  submit(0, rand_job(12));
  wait_started(0, sb_ring_starts[0] + 1, 2000, "ABORT from DRAINING");
  repeat (10) @(posedge clk);
  ring_ctrl(0, 1'b1, 1'b1, 1'b0);
  wait_state(0, RING_DRAINING, 4, "ABORT from DRAINING");
  hold_state(0, RING_DRAINING, 10, "ABORT from DRAINING");
  ring_ctrl(0, 1'b1, 1'b0, 1'b1);
  wait_state(0, RING_ABORTING, 4, "ABORT from DRAINING");
  tb_hold = 1'b0;
  wait_state(0, RING_STOPPED, 20000, "ABORT from DRAINING");
  if (ring_stat[0].cons != RING_IDX_W'((cons0 + 1) % 5) || ring_stat[0].err_code != ST_ABORTED)
  begin
    sb_err("ABORT from DRAINING: CONS or ERR_CODE");
  end
  wait_quiet(3000, "ABORT from DRAINING");

  // A bad descriptor behind a running job: writes while the error is pending have no effect.
  ring_ctrl(0, 1'b1, 1'b0, 1'b0);
  tb_hold = 1'b1;
  cons0   = ring_stat[0].cons;
  void'(put_job(0, rand_job(12)));
  j = rand_job(6);
  j.clip = 0;
  ea = put_job(0, j);
  doorbell(0);
  wait_started(0, sb_ring_starts[0] + 1, 2000, "error pending");
  repeat (60) @(posedge clk);
  if (!sb_halt_pend[0]) sb_err("error pending: bad descriptor not seen");
  ring_ctrl(0, 1'b1, 1'b0, 1'b1);
  hold_state(0, RING_RUNNING, 10, "error pending, ABORT");
  ring_ctrl(0, 1'b1, 1'b1, 1'b0);
  hold_state(0, RING_RUNNING, 10, "error pending, DRAIN");
  ring_ctrl(0, 1'b0, 1'b0, 1'b0);
  hold_state(0, RING_RUNNING, 10, "error pending, ENABLE 0");
  tb_hold = 1'b0;
  wait_state(0, RING_HALTED, 20000, "error pending");
  if (ring_stat[0].err_code != ST_BAD_DESC || ring_stat[0].err_addr !== ea) begin
    sb_err("error pending: ERR_CODE or ERR_ADDR");
  end
  wait_quiet(3000, "error pending");
  ring_no_effect(0, RING_HALTED, "HALTED");
  j.clip = 5;
  jm_store(ea, j);
  ring_ctrl(0, 1'b1, 1'b0, 1'b0);
  wait_empty(0, 20000, "after HALTED");
  wait_quiet(3000, "after HALTED");

  // Errors of active jobs: H/y read error of the older job (the younger one's descriptor is
  // dropped), read error once both jobs are in contexts, LLR write error, failed status write,
  // and a read error while DRAINING; each ends HALTED with its code, then runs again.
  for (int kind = 0; kind < 5; kind++) begin
    string what;
    vtm_status_e code;
    int unsigned want_starts;
    what = (kind == 0) ? "read error, older job" : (kind == 1) ? "read error, two jobs" :
        (kind == 2) ? "write error" : (kind == 3) ? "status write error" :
        "read error while DRAINING";
    code = (kind == 2 || kind == 3) ? ST_WR_ERR : ST_RD_ERR;
    ring_bg();
    wr_hold = (kind != 3);
    tb_hold = (kind == 4);
    dc0 = ring_stat[0].done_count;
    for (int k = 0; k < 3; k++) begin
      j = rand_job(12);
      j.v = 16 + ($urandom % 24);
      j.flags = 32'h2;
      void'(put_job(0, j));
    end
    st0 = sb_ring_starts[0];
    want_starts = (kind == 1 || kind == 2) ? 2 : 1;
    if (kind == 3) begin
      st_err_ring = 0;
      st_err_arm  = 1'b1;
    end
    doorbell(0);
    wait_started(0, st0 + want_starts, 5000, what);
    if (kind == 4) begin
      ring_ctrl(0, 1'b1, 1'b1, 1'b0);
      wait_state(0, RING_DRAINING, 4, what);
    end
    @(negedge clk);
    if (kind == 2) begin
      wr_err_ring = 0;
      wr_err_arm  = 1'b1;
    end else if (kind != 3) begin
      rd_err_ring = 0;
      rd_err_arm  = 1'b1;
    end
    @(negedge clk);
    rd_err_arm = 1'b0;
    wr_err_arm = 1'b0;
    st_err_arm = 1'b0;
    repeat (30) @(posedge clk);
    wr_hold = 1'b0;
    tb_hold = 1'b0;
    wait_state(0, RING_HALTED, 20000, what);
    if (ring_stat[0].err_code != code) begin
      sb_err($sformatf("%s: ERR_CODE %0d, expected %0d", what, ring_stat[0].err_code, code));
    end
    if (ring_stat[0].done_count == dc0) sb_err({what, ": the failing job was not counted"});
    wait_quiet(3000, what);
    ring_ctrl(0, 1'b1, 1'b0, 1'b0);
    wait_empty(0, 20000, {what, ", restart"});
    wait_quiet(3000, {what, ", restart"});
  end

  ring_single_step();

  // SIZE written in STOPPED: CONS and the fetch pointer 0.
  ring_ctrl(0, 1'b1, 1'b1, 1'b0);
  wait_state(0, RING_STOPPED, 2000, "DRAIN before SIZE");
  reg_size(0, 7, ok);
  sw_prod[0] = 0;
  @(posedge clk);
  @(posedge clk);
  if (ring_stat[0].cons != 0) sb_err($sformatf("SIZE write: CONS %0d", ring_stat[0].cons));
  for (int k = 0; k < 3; k++) void'(put_job(0, rand_job(6)));
  doorbell(0);
  ring_ctrl(0, 1'b1, 1'b0, 1'b0);
  wait_empty(0, 20000, "after SIZE");
  if (bg != 0) wait_empty(bg, 40000, "background ring");
  wait_quiet(3000, "end");
endtask
