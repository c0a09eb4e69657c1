// tb_jm_bucket: self-checking unit testbench of vtm_jm_bw_bucket, one ring's token bucket
//   (doc/units/vtm_job_mgr.rst, "Bandwidth regulation"; doc/registers.rst, BW_RATE, BW_BURST,
//   BW_LEVEL).
// Function: drives the configuration levels, the ring's offered tile with its cost parts and
//   its descriptor request directly, and takes each item as the dispatcher and the descriptor
//   arbiter do: only when it may go (tile_ok_o and not tile_wait_o; desc_ok_o), with random
//   delays. A new tile is offered from the second cycle after the last take, so takes are at
//   least three cycles apart, as the tile generator makes them. Every output is compared in every
//   cycle with the timed model of tb_jm_bucket_model; the ideal bucket of the register map
//   checks that no item goes without its tokens, that the level (the charge not yet in it
//   added back) is never above it and at most two beats below it, that an item it can pay for
//   is not held past its second offered cycle, and that the level never passes BURST.
// Tests (+TEST=<name>, +SEED=<n>, +WATCHDOG=<cycles>):
//   rates   rates near 0 (1, 2, 3), 1 % of the bus, near and at the bus rate (0xFFFF,
//           0x1_0000) and 0, each with BURST 64 and 65535 and a greedy dispatcher;
//   burst   BURST lowered below the level and raised, while full, while throttled;
//   change  RATE changed and EN toggled while throttled, with items offered;
//   wrap    the level at 65535 beats with RATE 0x1_0000 and 0xFFFF, and from empty to full,
//           with the largest costs (no wrap of the level or its sums);
//   reset   asynchronous resets in every state (regulated, throttled, full);
//   random  all of it at random.
// Each test fails unless its events happened (takes, throttled cycles, caps, carries).
// Latency: none (testbench). Handshakes: the bucket's take pulses.
module tb_jm_bucket #(
    parameter int unsigned AXI_DW = 128
);
  import vtm_pkg::*;
  import vtm_jm_pkg::*;

  localparam int unsigned MaxErrors = 20;
  // Largest parts of a tile's cost (register map: 4 x 4 H, four y vectors, 128 LLR bytes at
  // the worst offsets): H, y, LLR.
  localparam int unsigned HMax = (AXI_DW == 128) ? 5 : 9;
  localparam int unsigned YMax = (AXI_DW == 128) ? 8 : 12;
  localparam int unsigned LMax = (AXI_DW == 128) ? 9 : 17;

  logic                  clk;
  logic                  rst_n;
  logic                  cfg_en;
  logic [ BW_RATE_W-1:0] cfg_rate;
  logic [BW_BURST_W-1:0] cfg_burst;
  logic                  tile_valid;
  logic [ BW_PART_W-1:0] bw_h;
  logic [ BW_PART_W-1:0] bw_y;
  logic [ BW_PART_W-1:0] bw_llr;
  logic                  bw_status;
  logic                  tile_take;
  logic                  desc_req;
  logic                  desc_take;
  logic                  tile_ok;
  logic                  tile_wait;
  logic                  desc_ok;
  logic                  throttled;
  logic [BW_LEVEL_W-1:0] level;

  vtm_jm_bw_bucket #(
      .AXI_DW(AXI_DW)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_en_i        (cfg_en),
      .cfg_rate_i      (cfg_rate),
      .cfg_burst_i     (cfg_burst),
      .tile_valid_i    (tile_valid),
      .tile_bw_h_i     (bw_h),
      .tile_bw_y_i     (bw_y),
      .tile_bw_llr_i   (bw_llr),
      .tile_bw_status_i(bw_status),
      .tile_take_i     (tile_take),
      .desc_req_i      (desc_req),
      .desc_take_i     (desc_take),
      .tile_ok_o       (tile_ok),
      .tile_wait_o     (tile_wait),
      .desc_ok_o       (desc_ok),
      .throttled_o     (throttled),
      .level_o         (level)
  );

  `include "tb_jm_bucket_model.svh"

tb_jm_bucket_model model;
  int unsigned cycle;
  int unsigned watchdog;
  int unsigned errors;
  int unsigned rng_state;
  string test_name;
  // Stimulus knobs: per mille of cycles in which a new tile is offered once the last is taken,
  // in which an offered item that may go is taken, in which a descriptor request is raised;
  // cost mode 0 random parts, 1 largest parts, 2 cost 1.
  int unsigned tile_pm;
  int unsigned take_pm;
  int unsigned desc_pm;
  int unsigned cost_mode;
  // Stimulus state.
  bit gap;  // the cycle after a tile take: no tile offered
  int unsigned tile_age;  // cycles the present tile has been offered
  int unsigned desc_age;
  bit reset_now;
  int unsigned n_ideal_checks;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d (%s): %s", cycle, test_name, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "tb_jm_bucket: too many errors");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned tile_cost();
    return int'(bw_h) + int'(bw_y) + int'(bw_llr) + int'(bw_status);
  endfunction

  function automatic void new_tile();
    case (cost_mode)
      1: begin
        bw_h = BW_PART_W'(HMax);
        bw_y = BW_PART_W'(YMax);
        bw_llr = BW_PART_W'(LMax);
        bw_status = 1'b1;
      end
      2: begin
        bw_h = '0;
        bw_y = '0;
        bw_llr = 1;
        bw_status = 1'b0;
      end
      default: begin
        bw_h = BW_PART_W'(rnd() % (HMax + 1));
        bw_y = BW_PART_W'(rnd() % (YMax + 1));
        bw_llr = BW_PART_W'(1 + rnd() % LMax);
        bw_status = 1'(rnd() % 4 == 0);
      end
    endcase
  endfunction

  // Checks of this cycle's outputs (after a falling edge), then the cycle's inputs and takes.
  function automatic void check_outputs();
    if (level !== model.level() || tile_ok !== model.tile_ok() || tile_wait !== model.tile_wait(
            tile_valid
        ) || desc_ok !== model.desc_ok() || throttled !== model.throttled) begin
      fail($sformatf(
           {
             "level 0x%08h ok %b wait %b desc_ok %b throttled %b; model 0x%08h ok %b",
             " wait %b desc_ok %b throttled %b"
           },
           level,
           tile_ok,
           tile_wait,
           desc_ok,
           throttled,
           model.level(),
           model.tile_ok(),
           model.tile_wait(
               tile_valid
           ),
           model.desc_ok(),
           model.throttled
           ));
    end
    // Register map: the level never above BURST (the cap of the last cycle); the level, with
    // the charge not yet in it, never above the ideal bucket (no token created: the design's
    // level only lags, by the carry not yet added) and at most two beats below it.
    if (model.en_q) begin
      longint d = longint'(level) - model.pending() - model.ideal;
      n_ideal_checks++;
      if (d > 0 || d < -2 * tb_jm_bucket_model::One) begin
        fail($sformatf(
             "level 0x%08h, charge pending %0d, ideal bucket 0x%0h",
             level,
             model.pending() >> 16,
             model.ideal
             ));
      end
    end
  endfunction

  logic [BW_BURST_W-1:0] burst_last;

  // Configuration and reset of the next cycle, set by the test sequence after tick_done.
  bit cfg_en_n;
  int unsigned cfg_rate_n;
  int unsigned cfg_burst_n;
  event tick_done;

  bit started;

  always @(negedge clk)
    if (started) begin
      cfg_en = cfg_en_n;
      cfg_rate = BW_RATE_W'(cfg_rate_n);
      cfg_burst = BW_BURST_W'(cfg_burst_n);
      // This cycle's offers, after the last cycle's takes.
      if (tile_take) begin
        tile_valid = 1'b0;
        gap = 1'b1;
        tile_age = 0;
      end else if (tile_valid) begin
        tile_age++;
      end else if (gap) begin
        gap = 1'b0;
      end else if (rnd() % 1000 < tile_pm) begin
        tile_valid = 1'b1;
        tile_age   = 1;
        new_tile();
      end
      if (desc_take) begin
        desc_req = 1'b0;
        desc_age = 0;
      end else if (desc_req) begin
        desc_age++;
      end else if (rnd() % 1000 < desc_pm) begin
        desc_req = 1'b1;
        desc_age = 1;
      end
      if (reset_now) begin
        tile_valid = 1'b0;
        desc_req   = 1'b0;
        tile_age   = 0;
        desc_age   = 0;
      end
      // The outputs that follow the offers combinationally settle before they are checked.
      #1;
      cycle++;
      if (cycle > watchdog) begin
        $display("ERROR (%s): watchdog, test not finished after %0d cycles", test_name, watchdog);
        $display("TEST FAILED");
        $fatal(1, "tb_jm_bucket: watchdog");
      end
      if (reset_now) begin
        rst_n = 1'b0;
        model.reset();
        tile_take = 1'b0;
        desc_take = 1'b0;
      end else begin
        if (!rst_n) rst_n = 1'b1;
        check_outputs();
        if (level > {burst_last, 16'h0})
          fail($sformatf("level 0x%08h above BURST %0d", level, burst_last));
        // Ideal bucket: an item it can pay for, offered for two cycles, may go.
        if (model.en_q && tile_valid && tile_age >= 2 && !tile_ok &&
          model.ideal >= longint'(tile_cost() + 2) * tb_jm_bucket_model::One) begin
          fail($sformatf(
               "tile of %0d beats held with %0d beats in the ideal bucket",
               tile_cost(),
               model.ideal >> 16
               ));
        end
        if (model.en_q && desc_req && desc_age >= 2 && !desc_ok &&
          model.ideal >= longint'(tb_jm_bucket_model::DescThr + 2) * tb_jm_bucket_model::One)
      begin
          fail($sformatf(
               "descriptor read held with %0d beats in the ideal bucket", model.ideal >> 16));
        end
        // Takes: only what may go.
        tile_take = tile_valid && tile_ok && !tile_wait && (rnd() % 1000 < take_pm);
        desc_take = desc_req && desc_ok && (rnd() % 1000 < take_pm);
        model.step(cfg_en, int'(cfg_rate), int'(cfg_burst), tile_valid, tile_cost(), tile_take,
                   desc_req, desc_take);
        if ((tile_take || desc_take) && model.ideal < 0) begin
          fail($sformatf("an item taken without its tokens: ideal bucket %0d", model.ideal));
        end
        if (model.n_negative != 0) begin
          fail("the charges take the level below 0");
          model.n_negative = 0;
        end
        burst_last = cfg_burst;
      end
      ->tick_done;
    end

  task automatic cycles(int unsigned n);
    repeat (n) @(tick_done);
  endtask

  // Configuration as the register file drives it (changes at a falling edge).
  task automatic set_cfg(bit en, int unsigned rate, int unsigned burst);
    cfg_en_n = en;
    cfg_rate_n = rate;
    cfg_burst_n = burst;
  endtask

  task automatic do_reset(int unsigned n);
    reset_now = 1'b1;
    cycles(n);
    reset_now = 1'b0;
  endtask

  // Waits until the bucket is nearly empty (the ring throttled), or n cycles.
  task automatic until_throttled(int unsigned n);
    for (int unsigned i = 0; i < n && !throttled; i++) cycles(1);
  endtask

  task automatic test_rates();
    int unsigned rates[9] = '{1, 2, 3, 655, 6554, 32768, 65535, 65536, 0};
    tile_pm = 1000;
    take_pm = 1000;
    desc_pm = 50;
    foreach (rates[k]) begin
      for (int unsigned b = 0; b < 2; b++) begin
        cost_mode = rnd() % 2;
        set_cfg(1'b0, 0, 64);
        cycles(4);
        set_cfg(1'b1, rates[k], b ? 65535 : 64);
        cycles(b ? 4000 : 1500);
        until_throttled(70000);
        cycles(300);
      end
    end
  endtask

  task automatic test_burst();
    tile_pm   = 300;
    take_pm   = 700;
    desc_pm   = 20;
    cost_mode = 0;
    set_cfg(1'b1, 3000, 65535);
    cycles(200);
    for (int unsigned k = 0; k < 40; k++) begin
      // Full: lower BURST below the level, then raise it.
      tile_pm = 0;
      desc_pm = 0;
      set_cfg(1'b1, 20000 + rnd() % 40000, 64 + rnd() % 2000);
      cycles(300);
      set_cfg(1'b1, cfg_rate_n, 64 + rnd() % 65472);
      cycles(50 + rnd() % 200);
      // Throttled: BURST changed while the ring waits for tokens.
      tile_pm = 1000;
      desc_pm = 50;
      take_pm = 1000;
      set_cfg(1'b1, 1 + rnd() % 2000, cfg_burst_n);
      until_throttled(40000);
      cycles(rnd() % 20);
      set_cfg(1'b1, cfg_rate_n, 64 + rnd() % 200);
      cycles(rnd() % 300);
      set_cfg(1'b1, cfg_rate_n, 64 + rnd() % 65472);
      cycles(100);
    end
  endtask

  task automatic test_change();
    tile_pm = 1000;
    take_pm = 1000;
    desc_pm = 30;
    for (int unsigned k = 0; k < 60; k++) begin
      cost_mode = rnd() % 3;
      set_cfg(1'b1, 1 + rnd() % 4000, 64 + rnd() % 300);
      until_throttled(40000);
      cycles(rnd() % 40);
      case (rnd() % 4)
        0: set_cfg(1'b1, rnd() % 65537, cfg_burst_n);  // new RATE while throttled
        1: set_cfg(1'b0, cfg_rate_n, cfg_burst_n);  // EN 0 while throttled: full
        2: set_cfg(1'b1, 0, cfg_burst_n);  // RATE 0: held
        default: begin  // EN off for one cycle, then on: starts full
          set_cfg(1'b0, cfg_rate_n, cfg_burst_n);
          cycles(1);
          set_cfg(1'b1, cfg_rate_n, cfg_burst_n);
        end
      endcase
      cycles(50 + rnd() % 500);
    end
  endtask

  task automatic test_wrap();
    // The largest level with the largest rate, items rare: the level rides the cap.
    tile_pm   = 2;
    take_pm   = 1000;
    desc_pm   = 1;
    cost_mode = 1;
    set_cfg(1'b1, 65536, 65535);
    cycles(3000);
    set_cfg(1'b1, 65535, 65535);
    cycles(3000);
    // From a drained bucket to full at the largest BURST: the whole range of the level.
    tile_pm = 1000;
    desc_pm = 100;
    set_cfg(1'b1, 0, 65535);
    until_throttled(100000);
    cycles(20);
    tile_pm = 0;
    desc_pm = 0;
    cycles(10);
    set_cfg(1'b1, 65535, 65535);
    cycles(70000);
    set_cfg(1'b1, 65536, 65535);
    cycles(100);
    // Drain with a rate near the bus rate and the largest costs.
    tile_pm = 1000;
    desc_pm = 200;
    set_cfg(1'b1, 65000, 65535);
    cycles(20000);
  endtask

  task automatic test_reset();
    tile_pm = 800;
    take_pm = 900;
    desc_pm = 50;
    for (int unsigned k = 0; k < 30; k++) begin
      cost_mode = rnd() % 3;
      set_cfg(1'b1, 1 + rnd() % 30000, 64 + rnd() % 1000);
      case (k % 3)
        0: until_throttled(20000);
        1: cycles(rnd() % 50);
        default: cycles(rnd() % 2000);
      endcase
      do_reset(1 + rnd() % 3);
      cycles(rnd() % 200);
    end
  endtask

  task automatic test_random(int unsigned n);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned c = rnd() % 100;
      tile_pm   = rnd() % 1001;
      take_pm   = 200 + rnd() % 801;
      desc_pm   = rnd() % 100;
      cost_mode = rnd() % 3;
      if (c < 60) set_cfg(1'b1, rnd() % 65537, cfg_burst_n);
      else if (c < 80) set_cfg(1'b1, cfg_rate_n, 64 + rnd() % 65472);
      else if (c < 90) set_cfg(1'b0, cfg_rate_n, cfg_burst_n);
      else if (c < 97) set_cfg(1'b1, rnd() % 200, 64 + rnd() % 100);
      else do_reset(1 + rnd() % 2);
      cycles(rnd() % 3000);
    end
  endtask

  initial begin
    started = 1'b0;
    errors = 0;
    cycle = 0;
    n_ideal_checks = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", rng_state)) rng_state = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 5_000_000;
    rng_state = rng_state * 2654435761 + 12345;
    if (rng_state == 0) rng_state = 1;
    model = new();
    tile_valid = 1'b0;
    desc_req = 1'b0;
    tile_take = 1'b0;
    desc_take = 1'b0;
    gap = 1'b0;
    tile_age = 0;
    desc_age = 0;
    bw_h = '0;
    bw_y = '0;
    bw_llr = '0;
    bw_status = 1'b0;
    tile_pm = 0;
    take_pm = 0;
    desc_pm = 0;
    cost_mode = 0;
    burst_last = 16'd64;
    set_cfg(1'b0, 0, 64);
    rst_n = 1'b0;
    reset_now = 1'b1;
    started = 1'b1;
    cycles(3);
    reset_now = 1'b0;
    case (test_name)
      "rates":  test_rates();
      "burst":  test_burst();
      "change": test_change();
      "wrap":   test_wrap();
      "reset":  test_reset();
      "random": test_random(300);
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    cycles(4);
    $display("tb_jm_bucket %s: %0d cycles, %0d tiles and %0d descriptor reads taken,", test_name,
             cycle, model.n_tiles, model.n_descs);
    $display("  %0d throttled cycles, %0d capped cycles, %0d fraction carries, %0d ideal checks",
             model.n_throttled, model.n_capped, model.n_refill_carry, n_ideal_checks);
    if (model.n_tiles == 0 || model.n_descs == 0) fail("no tile or no descriptor read taken");
    if (model.n_throttled == 0) fail("never throttled");
    if (model.n_capped == 0) fail("never at the cap");
    if (model.n_refill_carry == 0) fail("no fraction carry");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
