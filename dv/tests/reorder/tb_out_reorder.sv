// tb_out_reorder: self-checking unit testbench of vtm_out_reorder (doc/units/vtm_out_reorder.rst).
// Function: a distributor model numbers vectors 0, 1, 2, ... from reset (tag.seq = the low
//   SEQ_W bits), holds REORDER_DEPTH slot credits (one taken per vector sent, one returned per
//   rob_dist_free_o pulse) and sends each vector to one of NUM_LANES lane models; a lane model
//   returns its vectors in the order it took them, each after its own random or scheduled
//   latency, holding valid and data until ready. The write side is driven with random or
//   scheduled ready. The reference model of in-order release is the queue of sent vectors: the
//   k-th vector out must be the k-th vector sent, tag and LLRs bit-exact.
// Checked every cycle: every vector out against the queue head (also while it waits for
//   ready); no vector out that the unit has not accepted; frees never exceed the vectors
//   accepted in sequence order from the head, nor the vectors handed out plus the three entries
//   of the output FIFO; at most REORDER_DEPTH slots in use; a lane (which hands its result to an
//   entry of its own) is accepted at once when it offers NUM_LANES + 1 or more cycles after its
//   previous acceptance (its entry has been granted by then), and no lane waits more than
//   NUM_LANES - 1 cycles; no output valid and no free pulse in reset; no X on the outputs.
//   After each drain: every vector sent has left and has freed its slot exactly once.
// Tests (+TEST=<name>): random, window, kill, reset, wrap (see run_* below). Seed +SEED=<n>;
//   cycle watchdog +WATCHDOG=<cycles>: a test that has not finished by then fails.
// Latency: none (testbench). Handshakes: lane_rob valid/ready, rob_wr valid/ready, free pulse.
module tb_out_reorder #(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned DEPTH = 128
);
  import vtm_pkg::*;

  localparam int unsigned OutFifo = 3;  // output FIFO entries of the unit page (read-ahead)
  localparam int unsigned HsLatency = 5;  // lane handshake to vector valid, next in order
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned LaneOutW = $bits(vtm_lane_out_t);
  localparam int unsigned RandW = ((LaneOutW + 31) / 32) * 32;
  localparam int unsigned SeqN = 1 << SEQ_W;  // sequence numbers before the wrap

  typedef struct packed {
    logic [31:0]   n;    // count from reset; tag.seq is its low SEQ_W bits
    logic [31:0]   due;  // first cycle in which the lane may offer it
    vtm_lane_out_t d;
  } lane_item_t;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic          [NUM_LANES-1:0] lane_valid;
  logic          [NUM_LANES-1:0] lane_ready;
  vtm_lane_out_t [NUM_LANES-1:0] lane_data;
  logic                          wr_valid;
  logic                          wr_ready;
  vtm_wr_vec_t                   wr_vec;
  logic                          dist_free;

  vtm_out_reorder #(
      .NUM_LANES(NUM_LANES),
      .DEPTH    (DEPTH)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lane_rob_valid_i(lane_valid),
      .lane_rob_ready_o(lane_ready),
      .lane_rob_data_i (lane_data),
      .rob_wr_valid_o  (wr_valid),
      .rob_wr_ready_i  (wr_ready),
      .rob_wr_vec_o    (wr_vec),
      .rob_dist_free_o (dist_free)
  );

  // ---------------------------------------------------------------------------------------------
  // Model state (cleared by reset) and statistics
  // ---------------------------------------------------------------------------------------------
  vtm_wr_vec_t exp_q[$];  // sent, not yet out, in order
  lane_item_t lane_q[NUM_LANES][$];
  bit acc_ring[SeqN];  // accepted and above the prefix, by count modulo 2^SEQ_W
  int unsigned hs_cycle[int unsigned];  // lane handshake cycle
  int unsigned n_sent;  // vectors sent since reset
  int unsigned n_acc;  // accepted from the lanes
  int unsigned n_prefix;  // accepted in order from 0
  int unsigned n_out;  // handed to the write side
  int unsigned n_free;  // free pulses
  int unsigned credits;  // distributor's free-slot count
  int unsigned lane_wait[NUM_LANES];
  bit lane_acc_seen[NUM_LANES];  // the lane has had a result accepted since reset
  int unsigned lane_acc_cycle[NUM_LANES];  // cycle of its last acceptance
  bit head_seen;

  // Knobs, set by the test sequence at the falling edge.
  bit send_on;
  int unsigned send_left;
  int unsigned send_pct;
  int unsigned lane_mode;  // 0 random, 1 round robin, 2 window sched
  int unsigned lat_max[NUM_LANES];
  int unsigned long_pct;  // per mille: a long lane latency
  int unsigned long_max;
  int unsigned ready_mode;  // 0 random, 1 forced, 2 bursts
  int unsigned ready_pct;
  bit ready_val;
  int unsigned burst_off;
  int unsigned burst_on;
  int unsigned burst_cnt;
  bit lat_check;
  int unsigned win_base;  // window schedule: count of its vector 0
  int unsigned win_long;  // its latency
  logic [(1 << CTX_W)-1:0] kill_mask;  // contexts killed (lanes OR the bit in)
  int unsigned ctx_run;  // vectors per context run
  int unsigned ctx_cur;
  int unsigned ctx_left;
  int unsigned kill_pct;  // killed at send, independent of the mask
  int unsigned first_lat;  // latency of vector 0 after reset (0: none)

  // Statistics (not cleared by reset).
  int unsigned cycle;
  int unsigned watchdog;
  int unsigned errors;
  int unsigned rng_state;
  int unsigned tot_out;
  int unsigned ooo_acc;  // accepted ahead of a missing predecessor
  int unsigned contention;  // cycles with two or more lanes offering
  int unsigned out_stall;  // cycles with valid and not ready
  int unsigned max_used;  // most slots in use (sent - freed)
  int unsigned killed_out;
  int unsigned killed_run;
  int unsigned max_killed_run;
  int unsigned run_len;
  int unsigned max_run;
  int unsigned resets;
  int unsigned full_resets;  // resets with every slot in use
  int unsigned lat_checked;
  string test_name;

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  // xorshift32: the same sequence on every simulator for a given seed.
  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rnd() % 100) < pct;
  endfunction

  function automatic vtm_lane_out_t rnd_lane_out();
    logic [RandW-1:0] bits;
    for (int unsigned i = 0; i < RandW / 32; i++) begin
      bits[32*i+:32] = rnd();
    end
    return vtm_lane_out_t'(bits[LaneOutW-1:0]);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d (%s): %s", cycle, test_name, msg);
    if (errors >= MaxErrors) begin
      $display("%0d errors, stopping", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_out_reorder: too many errors");
    end
  endfunction

  function automatic vtm_wr_vec_t to_wr(vtm_lane_out_t d);
    vtm_wr_vec_t v;
    v.tag = d.tag;
    v.llr = d.llr;
    return v;
  endfunction

  function automatic void model_reset();
    exp_q.delete();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_q[l].delete();
      lane_wait[l] = 0;
      lane_acc_seen[l] = 1'b0;
    end
    for (int unsigned i = 0; i < SeqN; i++) acc_ring[i] = 1'b0;
    hs_cycle.delete();
    n_sent = 0;
    n_acc = 0;
    n_prefix = 0;
    n_out = 0;
    n_free = 0;
    credits = DEPTH;
    head_seen = 1'b0;
    ctx_left = 0;
    killed_run = 0;
    run_len = 0;
  endfunction

  // Lane and latency of the vector with count n.
  function automatic void pick_lane(input int unsigned n, output int unsigned lane,
                                    output int unsigned lat);
    case (lane_mode)
      1: lane = n % NUM_LANES;
      2: begin
        // Window schedule: vector win_base alone in lane 0 with latency win_long; the rest
        // spread over the other lanes, fast, so they all arrive before it.
        if (NUM_LANES == 1) lane = 0;
        else if (n == win_base) lane = 0;
        else lane = 1 + (n - win_base - 1) % (NUM_LANES - 1);
      end
      default: lane = rnd() % NUM_LANES;
    endcase
    lat = (lat_max[lane] == 0) ? 0 : rnd() % (lat_max[lane] + 1);
    if (long_pct != 0 && (rnd() % 1000) < long_pct) lat = 1 + rnd() % long_max;
    if (lane_mode == 2 && n == win_base) lat = win_long;
    if (n == 0 && first_lat != 0) lat = first_lat;
  endfunction

  // Distributor model: one vector per cycle at most, only with a free slot.
  function automatic void send_one();
    lane_item_t  it;
    int unsigned lane;
    int unsigned lat;
    if (ctx_left == 0) begin
      ctx_cur  = rnd() % (1 << CTX_W);
      ctx_left = 1 + rnd() % ctx_run;
    end
    ctx_left--;
    it.n = n_sent;
    it.d = rnd_lane_out();
    it.d.tag.seq = SEQ_W'(n_sent);
    it.d.tag.ctx = CTX_W'(ctx_cur);
    it.d.tag.killed = kill_mask[ctx_cur] | chance(kill_pct);
    pick_lane(n_sent, lane, lat);
    it.due = cycle + lat;
    lane_q[lane].push_back(it);
    exp_q.push_back(to_wr(it.d));
    n_sent++;
    credits--;
    send_left--;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clock, per-cycle checks and drive
  // ---------------------------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Checks on the values before each rising edge, then the model update and the next stimulus.
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) begin
      $display("ERROR cycle %0d (%s): watchdog, test not finished after %0d cycles", cycle,
               test_name, watchdog);
      $display("  sent %0d accepted %0d out %0d freed %0d credits %0d", n_sent, n_acc, n_out,
               n_free, credits);
      $display("TEST FAILED");
      $fatal(1, "tb_out_reorder: watchdog");
    end
    if (!rst_n) begin
      if (wr_valid !== 1'b0) fail($sformatf("rob_wr_valid_o %b in reset", wr_valid));
      if (dist_free !== 1'b0) fail($sformatf("rob_dist_free_o %b in reset", dist_free));
      model_reset();
      lane_valid <= '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) lane_data[l] <= rnd_lane_out();
      wr_ready <= chance(50);
    end else begin
      check_cycle();
      drive_cycle();
    end
  end

  function automatic void check_cycle();
    int unsigned offering;
    offering = 0;
    if ($isunknown(wr_valid)) fail("rob_wr_valid_o is X");
    if ($isunknown(dist_free)) fail("rob_dist_free_o is X");
    if ($isunknown(lane_ready)) fail("lane_rob_ready_o is X");
    // Lane side.
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (lane_valid[l]) offering++;
    end
    if (offering >= 2) contention++;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (!lane_valid[l]) continue;
      if (!lane_ready[l] && lane_acc_seen[l] && cycle > lane_acc_cycle[l] + NUM_LANES) begin
        fail($sformatf(
             "lane %0d offers %0d cycles after its last acceptance and is not accepted",
             l,
             cycle - lane_acc_cycle[l]
             ));
      end
      if (!lane_ready[l] && !lane_acc_seen[l]) begin
        fail($sformatf("lane %0d offers its first result and is not accepted", l));
      end
      if (lane_ready[l]) begin
        lane_item_t it;
        lane_acc_seen[l] = 1'b1;
        lane_acc_cycle[l] = cycle;
        it = lane_q[l].pop_front();
        n_acc++;
        lane_wait[l] = 0;
        if (it.n != n_prefix) ooo_acc++;
        acc_ring[it.n%SeqN] = 1'b1;
        hs_cycle[it.n] = cycle;
        while (acc_ring[n_prefix%SeqN]) begin
          acc_ring[n_prefix%SeqN] = 1'b0;
          n_prefix++;
        end
      end else begin
        lane_wait[l]++;
        if (lane_wait[l] > NUM_LANES - 1) begin
          fail($sformatf("lane %0d waits %0d cycles for its grant", l, lane_wait[l]));
        end
      end
    end
    // Write side.
    if (wr_valid === 1'b1) begin
      if (exp_q.size() == 0) begin
        fail($sformatf("vector seq %0d out with no vector outstanding", wr_vec.tag.seq));
      end else begin
        if (n_out >= n_prefix) begin
          fail($sformatf("vector %0d out before the unit accepted it", n_out));
        end
        if (wr_vec !== exp_q[0]) begin
          fail($sformatf(
               "vector %0d out: seq %0d ctx %0d killed %b",
               n_out,
               wr_vec.tag.seq,
               wr_vec.tag.ctx,
               wr_vec.tag.killed
               ));
          $display("  expected seq %0d ctx %0d killed %b", exp_q[0].tag.seq, exp_q[0].tag.ctx,
                   exp_q[0].tag.killed);
          $display("  tag out %h, expected %h", wr_vec.tag, exp_q[0].tag);
          $display("  llr out %h", wr_vec.llr);
          $display("  expected %h", exp_q[0].llr);
        end
        if (!head_seen) begin
          head_seen = 1'b1;
          if (lat_check && hs_cycle.exists(n_out)) begin
            lat_checked++;
            if (cycle - hs_cycle[n_out] != HsLatency) begin
              fail($sformatf(
                   "vector %0d valid %0d cycles after its lane handshake",
                   n_out,
                   cycle - hs_cycle[n_out]
                   ));
            end
          end
        end
        if (wr_ready) begin
          if (exp_q[0].tag.killed) begin
            killed_out++;
            killed_run++;
            if (killed_run > max_killed_run) max_killed_run = killed_run;
          end else begin
            killed_run = 0;
          end
          void'(exp_q.pop_front());
          if (hs_cycle.exists(n_out)) hs_cycle.delete(n_out);
          n_out++;
          tot_out++;
          head_seen = 1'b0;
          run_len++;
          if (run_len > max_run) max_run = run_len;
        end else begin
          out_stall++;
          run_len = 0;
        end
      end
    end else begin
      run_len = 0;
    end
    // Free side.
    if (dist_free === 1'b1) begin
      n_free++;
      credits++;
      if (credits > DEPTH) fail($sformatf("free pulse with all %0d slots free", DEPTH));
    end
    if (n_free > n_prefix) begin
      fail($sformatf("%0d frees, only %0d vectors in order present", n_free, n_prefix));
    end
    if (n_free > n_out + OutFifo) begin
      fail($sformatf("%0d frees, %0d out: more than %0d read ahead", n_free, n_out, OutFifo));
    end
  endfunction

  function automatic void drive_cycle();
    // Distributor model.
    if (send_on && send_left != 0 && credits != 0 && chance(send_pct)) send_one();
    if (n_sent - n_free > max_used) max_used = n_sent - n_free;
    // Lane models: a new offer after a transfer or while idle; held while not accepted.
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (!lane_valid[l] || lane_ready[l]) begin
        if (lane_q[l].size() != 0 && lane_q[l][0].due <= cycle) begin
          lane_item_t it;
          it = lane_q[l][0];
          // The lane ORs in the kill-mask bit of the vector's context.
          if (kill_mask[it.d.tag.ctx] && !it.d.tag.killed) begin
            it.d.tag.killed = 1'b1;
            lane_q[l][0] = it;
            exp_q[it.n-n_out].tag.killed = 1'b1;
          end
          lane_valid[l] <= 1'b1;
          lane_data[l]  <= it.d;
        end else begin
          lane_valid[l] <= 1'b0;
          lane_data[l]  <= rnd_lane_out();
        end
      end
    end
    // Write side ready.
    case (ready_mode)
      1: wr_ready <= ready_val;
      2: begin
        if (burst_cnt == 0) begin
          ready_val = !ready_val;
          burst_cnt = 1 + rnd() % (ready_val ? burst_on : burst_off);
        end
        burst_cnt--;
        wr_ready <= ready_val;
      end
      default: wr_ready <= chance(ready_pct);
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test sequences (knobs change at the falling edge, away from the checks)
  // ---------------------------------------------------------------------------------------------
  task automatic set_lanes(int unsigned lmax);
    for (int unsigned l = 0; l < NUM_LANES; l++) lat_max[l] = lmax;
  endtask

  task automatic default_knobs();
    send_on   = 1'b0;
    send_left = 0;
    send_pct  = 100;
    lane_mode = 0;
    set_lanes(3);
    long_pct = 0;
    long_max = 1;
    ready_mode = 1;
    ready_pct = 100;
    ready_val = 1'b1;
    burst_off = 1;
    burst_on = 1;
    burst_cnt = 0;
    lat_check = 1'b0;
    win_base = 0;
    win_long = 1;
    kill_mask = '0;
    ctx_run = 8;
    kill_pct = 0;
    first_lat = 0;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Stop sending, accept every vector, wait until all have left, then check the accounting.
  task automatic drain();
    send_on = 1'b0;
    ready_mode = 1;
    ready_val = 1'b1;
    @(negedge clk);
    while (exp_q.size() != 0) @(negedge clk);
    wait_cycles(2 * OutFifo + HsLatency);
    if (n_out != n_sent) fail($sformatf("drain: %0d sent, %0d out", n_sent, n_out));
    if (n_acc != n_sent) fail($sformatf("drain: %0d sent, %0d accepted", n_sent, n_acc));
    if (n_free != n_sent) fail($sformatf("drain: %0d sent, %0d slots freed", n_sent, n_free));
    if (credits != DEPTH) fail($sformatf("drain: %0d of %0d slots free", credits, DEPTH));
    if (wr_valid !== 1'b0) fail("drain: output valid with nothing outstanding");
  endtask

  // Send n vectors and wait until all are sent.
  task automatic send_all(int unsigned n);
    send_left = n;
    send_on   = 1'b1;
    while (send_left != 0) @(negedge clk);
  endtask

  task automatic pulse_reset(int unsigned ncyc);
    @(posedge clk);
    #2 rst_n = 1'b0;
    resets++;
    repeat (ncyc) @(posedge clk);
    #3 rst_n = 1'b1;
    @(negedge clk);
  endtask

  // (1) Random out-of-order completion from all lanes under random write back-pressure, in
  // phases of lane latency, send rate and ready pattern.
  task automatic run_random();
    for (int unsigned ph = 0; ph < 20; ph++) begin
      send_pct = 40 + rnd() % 61;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        case (rnd() % 4)
          0: lat_max[l] = 2;
          1: lat_max[l] = 20;
          2: lat_max[l] = 60;
          default: lat_max[l] = 4 * DEPTH;
        endcase
      end
      long_pct = (ph % 3 == 0) ? 0 : 20;
      long_max = 3 * DEPTH;
      if (ph % 2 == 0) begin
        ready_mode = 0;
        ready_pct  = 20 + rnd() % 81;
      end else begin
        ready_mode = 2;
        burst_off  = 2 + rnd() % (2 * DEPTH);
        burst_on   = 1 + rnd() % 20;
      end
      kill_pct = 10;
      send_all(400 + rnd() % (4 * DEPTH));
      if (ph % 4 == 3) drain();
    end
    drain();
    if (tot_out < 8000) fail($sformatf("only %0d vectors out", tot_out));
    if (NUM_LANES > 1 && ooo_acc < 500) fail($sformatf("only %0d out of order", ooo_acc));
    if (NUM_LANES > 1 && contention < 100) fail($sformatf("only %0d contention", contention));
    if (max_used != DEPTH) fail($sformatf("at most %0d of %0d slots in use", max_used, DEPTH));
    if (out_stall < 1000) fail($sformatf("only %0d output stall cycles", out_stall));
  endtask

  // (2) Latency of a vector next in order, the full window with the output stalled, release at
  // one vector per cycle, the window full again and again under ready bursts, and one vector in
  // and one out per cycle with every lane fast.
  task automatic run_window();
    int unsigned t0;
    int unsigned base;
    // Latency: one vector at a time, each next in order, ready high.
    lat_check = 1'b1;
    lane_mode = 1;
    set_lanes(0);
    for (int unsigned i = 0; i < 4 * NUM_LANES + 4; i++) begin
      send_all(1);
      wait_cycles(HsLatency + 4 + rnd() % 4);
      if (n_out != n_sent) fail($sformatf("latency: vector %0d not out", n_sent - 1));
    end
    lat_check = 1'b0;
    if (lat_checked < 4 * NUM_LANES + 4) fail($sformatf("latency: %0d checked", lat_checked));
    drain();
    // Full window: vector base waits in lane 0 while the DEPTH - 1 after it arrive.
    ready_mode = 1;
    ready_val = 1'b0;
    base = n_sent;
    lane_mode = 2;
    win_base = base;
    win_long = 4 * DEPTH + 40;
    set_lanes(2);
    if (NUM_LANES == 1) lat_max[0] = 0;
    send_left = DEPTH + OutFifo + 8;
    send_on = 1'b1;
    t0 = cycle;
    while (cycle < t0 + win_long - 10) begin
      @(negedge clk);
      if (n_free != base)
        fail($sformatf("window: %0d frees before vector %0d", n_free - base, base));
      if (wr_valid !== 1'b0) fail($sformatf("window: output valid before vector %0d", base));
    end
    if (n_sent - base != DEPTH) fail($sformatf("window: %0d sent, not %0d", n_sent - base, DEPTH));
    if (NUM_LANES > 1 && n_acc - base != DEPTH - 1) begin
      fail($sformatf("window: %0d accepted ahead of vector %0d", n_acc - base, base));
    end
    // Vector base arrives; OutFifo slots are read ahead and sent again; then nothing moves.
    wait_cycles(40 + 2 * DEPTH);
    if (n_acc != n_sent) fail($sformatf("stall: %0d sent, %0d accepted", n_sent, n_acc));
    if (n_free - base != OutFifo) begin
      fail($sformatf("stall: %0d frees, not %0d", n_free - base, OutFifo));
    end
    if (n_sent - base != DEPTH + OutFifo) fail($sformatf("stall: %0d sent", n_sent - base));
    if (credits != 0) fail($sformatf("stall: %0d slots free", credits));
    if (wr_valid !== 1'b1) fail("stall: no output valid with the window full");
    t0 = n_free;
    wait_cycles(3 * DEPTH);
    if (n_free != t0) fail("stall: a slot freed while the output is stalled");
    // Release: DEPTH + OutFifo vectors held, so as many leave in consecutive cycles.
    max_run   = 0;
    lane_mode = 0;
    set_lanes(0);
    ready_val = 1'b1;
    wait_cycles(DEPTH + OutFifo + 4);
    if (max_run < DEPTH + OutFifo) begin
      fail($sformatf("release: %0d consecutive vectors out, not %0d", max_run, DEPTH + OutFifo));
    end
    drain();
    // Window full again and again: long output stalls, random lanes, long lane latencies.
    lane_mode = 0;
    set_lanes(DEPTH);
    long_pct   = 30;
    long_max   = 2 * DEPTH;
    ready_mode = 2;
    burst_off  = 3 * DEPTH;
    burst_on   = DEPTH / 2 + 2;
    send_pct   = 100;
    send_all(12 * DEPTH + 300);
    drain();
    if (max_used != DEPTH) fail($sformatf("at most %0d of %0d slots in use", max_used, DEPTH));
    // One in and one out per cycle: lanes in turn, no latency, ready high. The distributor
    // model's loop (free pulse to the next vector accepted) is under 16 cycles, so the rate is
    // set by the unit once DEPTH is at least 16.
    long_pct  = 0;
    lane_mode = 1;
    set_lanes(0);
    ready_mode = 1;
    ready_val = 1'b1;
    send_left = 1000;
    send_on = 1'b1;
    wait_cycles(200);
    t0   = n_out;
    base = n_acc;
    wait_cycles(500);
    if (DEPTH >= 16 && (n_out - t0 != 500 || n_acc - base != 500)) begin
      fail($sformatf("rate: %0d in and %0d out in 500 cycles", n_acc - base, n_out - t0));
    end
    $display("rate: %0d in and %0d out in 500 cycles", n_acc - base, n_out - t0);
    drain();
  endtask

  // (3) Killed vectors pass like the others: contexts killed by the mask while their vectors
  // are in the lanes (the lane sets tag.killed), killed at send, whole windows killed.
  task automatic run_kill();
    ctx_run = 3 * DEPTH;
    set_lanes(30);
    long_pct   = 10;
    long_max   = 2 * DEPTH;
    ready_mode = 0;
    ready_pct  = 60;
    send_pct   = 90;
    for (int unsigned ph = 0; ph < 16; ph++) begin
      // Phase 5 and the start of phase 6: every context killed (more than DEPTH in a row).
      if (ph == 5) kill_mask = '1;
      send_left = 300 + rnd() % (2 * DEPTH);
      send_on   = 1'b1;
      wait_cycles(50 + rnd() % 200);
      // Kill some contexts while their vectors are in flight, free others.
      if (ph != 5) begin
        for (int unsigned c = 0; c < (1 << CTX_W); c++) begin
          if (chance(30)) kill_mask[c] = !kill_mask[c];
        end
      end
      if (ph == 6) kill_mask = '0;
      kill_pct = (ph % 4 == 1) ? 50 : 0;
      while (send_left != 0) @(negedge clk);
      if (ph % 5 == 4) drain();
    end
    drain();
    if (killed_out < 1000) fail($sformatf("only %0d killed vectors out", killed_out));
    if (max_killed_run < DEPTH) fail($sformatf("longest killed run %0d", max_killed_run));
  endtask

  // (4) Reset in the middle of traffic: with the window full and the output FIFO holding
  // vectors, with traffic moving, after the first vector. After each reset the vectors are
  // numbered from 0 again and vector 0 arrives late, so that a slot left valid, a head pointer
  // or a free pulse not reset shows.
  task automatic run_reset();
    set_lanes(10);
    long_pct  = 20;
    long_max  = DEPTH;
    first_lat = 30;
    for (int unsigned r = 0; r < 10; r++) begin
      first_lat = 20 + rnd() % 40;
      send_pct = 70 + rnd() % 31;
      ready_mode = 0;
      ready_pct = (r % 2 == 0) ? 10 : 70;
      send_left = 1 << 30;
      send_on = 1'b1;
      if (r % 3 == 0) begin
        // Window full, output stalled.
        ready_mode = 1;
        ready_val  = 1'b0;
        while (credits != 0 || n_acc != n_sent) @(negedge clk);
        wait_cycles(10);
        if (wr_valid === 1'b1 && n_free - n_out == OutFifo) full_resets++;
      end else begin
        wait_cycles(1 + rnd() % (4 * DEPTH + 100));
      end
      send_on = 1'b0;
      pulse_reset(1 + rnd() % 4);
      // After reset: traffic again from 0, checked, then drained.
      send_pct   = 80;
      ready_mode = 0;
      ready_pct  = 80;
      send_all(2 * DEPTH + rnd() % 200);
      if (r % 2 == 1) drain();
    end
    drain();
    if (resets < 10) fail($sformatf("only %0d resets", resets));
    if (full_resets < 3) fail($sformatf("only %0d resets with the window full", full_resets));
  endtask

  // (5) Sequence numbers wrap: more than 2^SEQ_W vectors from one reset.
  task automatic run_wrap();
    set_lanes(6);
    ready_mode = 0;
    ready_pct  = 90;
    send_pct   = 100;
    send_all((1 << SEQ_W) + 4 * DEPTH + 100);
    drain();
    if (tot_out <= (1 << SEQ_W) + DEPTH) fail($sformatf("only %0d vectors out", tot_out));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 1000000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    rng_state = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 32'h1;
    cycle = 0;
    errors = 0;
    tot_out = 0;
    ooo_acc = 0;
    contention = 0;
    out_stall = 0;
    max_used = 0;
    killed_out = 0;
    max_killed_run = 0;
    max_run = 0;
    resets = 0;
    full_resets = 0;
    lat_checked = 0;
    default_knobs();
    model_reset();
    lane_valid = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) lane_data[l] = rnd_lane_out();
    wr_ready = 1'b0;
    // The flops start from random values; the reset edge comes before the first clock edge, so
    // the checks in reset hold from the first cycle on.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    @(negedge clk);
    case (test_name)
      "random": run_random();
      "window": run_window();
      "kill":   run_kill();
      "reset":  run_reset();
      "wrap":   run_wrap();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    $display("tb_out_reorder %s NUM_LANES=%0d DEPTH=%0d seed %0d: %0d cycles, %0d vectors out,",
             test_name, NUM_LANES, DEPTH, seed, cycle, tot_out);
    $display("  %0d out of order, %0d contention cycles, %0d output stall cycles, %0d slots max,",
             ooo_acc, contention, out_stall, max_used);
    $display("  %0d killed out, %0d resets (%0d with the window full), %0d errors", killed_out,
             resets, full_resets, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_out_reorder failed");
    end
  end

endmodule
