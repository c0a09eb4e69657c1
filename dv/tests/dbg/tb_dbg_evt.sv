// tb_dbg_evt: self-checking unit testbench of vtm_dbg_evt, the debug unit's counter events
//   (doc/units/vtm_dbg.rst, "Counter events"; doc/registers.rst, "Performance counters").
// Function: drives the observed handshakes and status levels (vtm_dbg_evt_t) directly, within
//   the protocols they come from (no more than 16 read and 8 write bursts outstanding, no read
//   data or write response without a burst outstanding, no last element, last y vector, last
//   output vector, replay output or lane output without a holding, one tile command and one
//   distributor vector per cycle at most), and compares every mapped counter's increment in
//   every cycle with dbg_evt_model, written from the register map. Entries of engines, lanes
//   and rings that are not built are driven with random values in the test-chip set (the unit
//   must not read them).
// Tests (+TEST=<name>, +SEED=<n>, +WATCHDOG=<cycles>):
//   phases  directed phases: bursts outstanding filled to 16 and 8 (RD_NO_ID, WR_NO_ID) and
//           drained, tiles and vectors filled and drained, every handshake held valid and not
//           ready, ready and not valid, then idle;
//   random  phases with random valid, ready and last rates and random resets.
// Each test fails unless every mapped increment was seen above 0 and (but CYCLES) at 0, and a
//   lane's DP_USED and RELAXED increment above 1.
// Latency: none (testbench). Handshakes: none (inputs observed only).
module tb_dbg_evt #(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned NUM_RINGS = 8
);
  import vtm_pkg::*;
  import vtm_dbg_pkg::*;

  localparam int unsigned MaxErrors = 20;

  logic clk;
  logic rst_n;
  vtm_dbg_evt_t ev;
  logic [CNT_NUM-1:0][CNT_INC_W-1:0] inc;

  vtm_dbg_evt #(
      .NUM_QR   (NUM_QR),
      .NUM_LANES(NUM_LANES),
      .NUM_RINGS(NUM_RINGS)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .evt_i (ev),
      .inc_o (inc)
  );

  `include "dbg_evt_model.svh"

dbg_evt_model model;
  int unsigned cycle;
  int unsigned watchdog;
  int unsigned errors;
  int unsigned rng_state;
  longint unsigned checks;
  int unsigned resets;
  string test_name;
  // Knobs (per mille): valid, ready, last and first flags, status levels; unb: drive the
  // entries of units not built.
  int unsigned p_v, p_r, p_l, p_s;
  bit unb;
  int unsigned reset_left;
  bit started;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit pm(int unsigned p);
    return (rnd() % 1000) < p;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d (%s): %s", cycle, test_name, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "tb_dbg_evt: too many errors");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Inputs of one cycle, from the knobs and the occupancy before the cycle.
  function automatic void gen_inputs();
    int unsigned cmd_e;
    ev = '0;
    if (unb) begin
      for (int unsigned e = NUM_QR; e < QR_LIMIT; e++) ev.eng[e] = vtm_dbg_eng_evt_t'(rnd());
      for (int unsigned l = NUM_LANES; l < LANES_LIMIT; l++) begin
        ev.lane[l] = vtm_dbg_lane_evt_t'({rnd(), rnd()});
      end
      for (int unsigned r = NUM_RINGS; r < RINGS_LIMIT; r++) ev.throttled[r] = 1'(rnd());
    end
    // AXI.
    ev.m_axi_arvalid = pm(p_v);
    ev.m_axi_arready = pm(p_r) && model.rd_out < 16;
    ev.m_axi_rvalid = pm(p_v) && model.rd_out > 0;
    ev.m_axi_rready = pm(p_r);
    ev.m_axi_rlast = pm(p_l);
    ev.m_axi_awvalid = pm(p_v);
    ev.m_axi_awready = pm(p_r) && model.wr_out < 8;
    ev.m_axi_wvalid = pm(p_v);
    ev.m_axi_wready = pm(p_r);
    ev.m_axi_bvalid = pm(p_v) && model.wr_out > 0;
    ev.m_axi_bready = pm(p_r);
    ev.desc_last = pm(p_s);
    ev.dist_no_credit = pm(p_s);
    ev.dist_no_slot = pm(p_s);
    // Engines: one tile command at most per cycle (the dispatcher's shared command).
    cmd_e = pm(p_v) ? rnd() % NUM_QR : NUM_QR;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      int unsigned lasts = model.tb_occ[e];
      vtm_dbg_eng_evt_t g = '0;
      g.jm_tb_cmd_valid = (e == cmd_e);
      g.jm_tb_cmd_ready = pm(p_r) && model.tb_occ[e] < 12;
      g.tb_qr_valid = pm(p_v);
      g.tb_qr_ready = pm(p_r);
      g.tb_qr_first = pm(p_l);
      g.tb_qr_last = pm(p_l);
      if (g.tb_qr_valid && g.tb_qr_ready) begin
        if (g.tb_qr_last) begin
          if (lasts > 0) lasts--;
          else g.tb_qr_last = 1'b0;
        end
        if (g.tb_qr_first && model.qr_occ[e] >= 12) g.tb_qr_first = 1'b0;
      end
      g.tb_rep_valid = pm(p_v);
      g.tb_rep_ready = pm(p_r) && model.rep_held[e] < 10;
      g.tb_rep_last  = pm(p_l);
      if (g.tb_rep_valid && g.tb_rep_ready && g.tb_rep_last && lasts == 0) g.tb_rep_last = 1'b0;
      g.qr_dist_valid = pm(p_v);
      g.qr_dist_ready = pm(p_r);
      g.qr_dist_last  = pm(p_l);
      if (g.qr_dist_valid && g.qr_dist_ready && model.qr_occ[e] == 0) g.qr_dist_last = 1'b0;
      g.qr_rep_valid = pm(p_v);
      g.qr_rep_ready = pm(p_r);
      g.rep_dist_valid = pm(p_v) && model.rep_held[e] > 0;
      g.rep_dist_ready = pm(p_r);
      g.rep_dist_last = pm(p_l);
      g.gated = pm(p_s);
      ev.eng[e] = g;
    end
    // Lanes: one distributor vector at most per cycle.
    begin
      int unsigned dl = pm(p_v) ? rnd() % NUM_LANES : NUM_LANES;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        vtm_dbg_lane_evt_t g = '0;
        g.dist_lane_valid = (l == dl) && model.lane_occ[l] < 20;
        g.lane_rob_valid = pm(p_v) && model.lane_occ[l] > 0;
        g.lane_rob_ready = pm(p_r);
        g.dp_used = DP_CNT_W'(rnd());
        g.relaxed_fills = DP_CNT_W'(rnd());
        g.starved = pm(p_s);
        g.dp_hold = pm(p_s);
        g.gated = pm(p_s);
        ev.lane[l] = g;
      end
    end
    for (int unsigned r = 0; r < NUM_RINGS; r++) ev.throttled[r] = pm(p_s);
  endfunction

  function automatic void check_outputs();
    for (int unsigned i = 0; i < CNT_NUM; i++) begin
      if (!model.mapped[i]) continue;
      checks++;
      if (inc[i] !== CNT_INC_W'(model.exp_inc[i])) begin
        fail($sformatf("increment of counter %0d: %0d, model %0d", i, inc[i], model.exp_inc[i]));
      end
    end
  endfunction

  // After each falling edge: the increment of the cycle checked, the inputs driven, the model
  // stepped.
  always @(negedge clk) begin
    if (started) begin
      cycle++;
      if (cycle > watchdog) begin
        $display("ERROR (%s): watchdog, test not finished after %0d cycles", test_name, watchdog);
        $display("TEST FAILED");
        $fatal(1, "tb_dbg_evt: watchdog");
      end
      if (reset_left > 0) begin
        reset_left--;
        rst_n = 1'b0;
        model.reset();
        gen_inputs();
      end else begin
        rst_n = 1'b1;
        check_outputs();
        gen_inputs();
        model.step(ev);
      end
    end
  end

  task automatic run(int unsigned n, int unsigned v, int unsigned r, int unsigned l,
                     int unsigned s);
    p_v = v;
    p_r = r;
    p_l = l;
    p_s = s;
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(int unsigned n);
    reset_left = n;
    resets++;
    @(negedge clk);
    while (reset_left > 0) @(negedge clk);
  endtask

  task automatic test_phases();
    // Read and write bursts taken and never answered: 16 and 8 outstanding, then drained.
    run(400, 900, 900, 100, 100);
    run(200, 500, 1000, 1000, 500);
    run(300, 1000, 0, 500, 0);  // valid and never ready
    run(300, 0, 1000, 500, 1000);  // ready and never valid
    // Tiles and vectors filled (lasts rare), then drained (lasts every transfer).
    run(500, 700, 700, 20, 300);
    run(800, 800, 800, 1000, 300);
    run(200, 0, 0, 0, 0);  // idle
    for (int unsigned k = 0; k < 20; k++) begin
      run(300, rnd() % 1001, rnd() % 1001, rnd() % 1001, rnd() % 1001);
    end
    do_reset(2);
    run(300, 600, 600, 200, 300);
  endtask

  task automatic test_random(int unsigned n);
    for (int unsigned k = 0; k < n; k++) begin
      if (rnd() % 16 == 0) do_reset(1 + rnd() % 3);
      unb = (NUM_QR < QR_LIMIT || NUM_LANES < LANES_LIMIT || NUM_RINGS < RINGS_LIMIT) &&
          (rnd() % 2 == 0);
      run(50 + rnd() % 500, rnd() % 1001, rnd() % 1001, rnd() % 1001, rnd() % 1001);
    end
  endtask

  initial begin
    errors = 0;
    started = 1'b0;
    cycle = 0;
    checks = 0;
    resets = 0;
    unb = 1'b0;
    p_v = 0;
    p_r = 0;
    p_l = 0;
    p_s = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", rng_state)) rng_state = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 1_000_000;
    rng_state = rng_state * 2654435761 + 12345;
    if (rng_state == 0) rng_state = 1;
    model = new();
    ev = '0;
    rst_n = 1'b0;
    reset_left = 3;
    started = 1'b1;
    @(negedge clk);
    while (reset_left > 0) @(negedge clk);
    case (test_name)
      "phases": test_phases();
      "random": test_random(200);
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    run(4, 0, 0, 0, 0);
    begin
      int unsigned n_mapped = 0;
      int unsigned n_unseen = 0;
      for (int unsigned i = 0; i < CNT_NUM; i++) begin
        if (!model.mapped[i]) continue;
        n_mapped++;
        if (model.n_nonzero[i] == 0 || (i != 0 && model.n_zero[i] == 0)) begin
          n_unseen++;
          fail($sformatf(
               "counter %0d: increment above 0 in %0d cycles, 0 in %0d",
               i,
               model.n_nonzero[i],
               model.n_zero[i]
               ));
        end
      end
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (model.max_inc[48+8*l+5] < 2 || model.max_inc[48+8*l+6] < 2) begin
          fail($sformatf("lane %0d: no DP_USED or RELAXED increment above 1", l));
        end
      end
      $display("tb_dbg_evt %s: %0d cycles, %0d increments checked over %0d counters, %0d resets",
               test_name, cycle, checks, n_mapped, resets);
      $display("  cycles with RD_NO_ID %0d, WR_NO_ID %0d; counters not seen both ways %0d",
               model.n_nonzero[4], model.n_nonzero[7], n_unseen);
    end
    if (checks == 0) fail("no increment checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
