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

  `include "dbg_tb_drv.svh"
  `include "dbg_evt_model.svh"

dbg_tb_drv drv;
  dbg_tb_hs #(NUM_QR, NUM_LANES, NUM_RINGS) hs;
  dbg_evt_model model;
  longint unsigned checks;
  int unsigned resets;
  // Knobs (per mille): valid, ready, last and first flags, status levels; unb: drive the
  // entries of units not built.
  int unsigned p_v, p_r, p_l, p_s;
  bit unb;
  int unsigned reset_left;
  bit started;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Inputs of one cycle, from the knobs and the occupancy before the cycle.
  function automatic void gen_inputs();
    ev = '0;
    if (unb) begin
      for (int unsigned e = NUM_QR; e < QR_LIMIT; e++) ev.eng[e] = vtm_dbg_eng_evt_t'(drv.rnd());
      for (int unsigned l = NUM_LANES; l < LANES_LIMIT; l++) begin
        ev.lane[l] = vtm_dbg_lane_evt_t'({drv.rnd(), drv.rnd()});
      end
      for (int unsigned r = NUM_RINGS; r < RINGS_LIMIT; r++) ev.throttled[r] = 1'(drv.rnd());
    end
    ev = hs.gen(
        ev,
        model.rd_out,
        model.wr_out,
        model.tb_occ,
        model.qr_occ,
        model.rep_held,
        model.lane_occ,
        p_v,
        p_r,
        p_l,
        p_s,
        p_s,
        1'b1
    );
  endfunction

  function automatic void check_outputs();
    for (int unsigned i = 0; i < CNT_NUM; i++) begin
      if (!model.mapped[i]) continue;
      checks++;
      if (inc[i] !== CNT_INC_W'(model.exp_inc[i])) begin
        drv.fail($sformatf("increment of counter %0d: %0d, model %0d", i, inc[i], model.exp_inc[i]
                 ));
      end
    end
  endfunction

  // After each falling edge: the increment of the cycle checked, the inputs driven, the model
  // stepped.
  always @(negedge clk) begin
    if (started) begin
      drv.tick();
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
      run(300, drv.rnd() % 1001, drv.rnd() % 1001, drv.rnd() % 1001, drv.rnd() % 1001);
    end
    do_reset(2);
    run(300, 600, 600, 200, 300);
  endtask

  task automatic test_random(int unsigned n);
    for (int unsigned k = 0; k < n; k++) begin
      if (drv.rnd() % 16 == 0) do_reset(1 + drv.rnd() % 3);
      unb = (NUM_QR < QR_LIMIT || NUM_LANES < LANES_LIMIT || NUM_RINGS < RINGS_LIMIT) &&
          (drv.rnd() % 2 == 0);
      run(50 + drv.rnd() % 500, drv.rnd() % 1001, drv.rnd() % 1001, drv.rnd() % 1001,
          drv.rnd() % 1001);
    end
  endtask

  initial begin
    started = 1'b0;
    checks = 0;
    resets = 0;
    unb = 1'b0;
    p_v = 0;
    p_r = 0;
    p_l = 0;
    p_s = 0;
    drv = new("tb_dbg_evt", 1_000_000);
    hs = new(drv);
    model = new();
    ev = '0;
    rst_n = 1'b0;
    reset_left = 3;
    started = 1'b1;
    @(negedge clk);
    while (reset_left > 0) @(negedge clk);
    case (drv.test_name)
      "phases": test_phases();
      "random": test_random(200);
      default:  drv.fail($sformatf("unknown test %s", drv.test_name));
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
          drv.fail($sformatf(
                   "counter %0d: increment above 0 in %0d cycles, 0 in %0d",
                   i,
                   model.n_nonzero[i],
                   model.n_zero[i]
                   ));
        end
      end
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (model.max_inc[48+8*l+5] < 2 || model.max_inc[48+8*l+6] < 2) begin
          drv.fail($sformatf("lane %0d: no DP_USED or RELAXED increment above 1", l));
        end
      end
      $display("tb_dbg_evt %s: %0d cycles, %0d increments checked over %0d counters, %0d resets",
               drv.test_name, drv.cycle, checks, n_mapped, resets);
      $display("  cycles with RD_NO_ID %0d, WR_NO_ID %0d; counters not seen both ways %0d",
               model.n_nonzero[4], model.n_nonzero[7], n_unseen);
    end
    if (checks == 0) drv.fail("no increment checked");
    drv.finish();
  end

endmodule
