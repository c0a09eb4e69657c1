// tb_dbg_trace: self-checking unit testbench of vtm_dbg_trace, the trace's event queue, RAM and
//   register window (doc/units/vtm_dbg.rst, "Trace"; doc/registers.rst, "Trace").
// Function: drives the window request (as vtm_dbg does: only offsets 0x800 - 0xBFC, one cycle
//   each, at least two cycles apart as behind the APB crossing) and every class's event sources
//   directly, and compares every answer (read data, PSLVERR) and trace_full_o in every cycle
//   with dbg_trace_model, written from the register map. Entries are read back through
//   TRACE_RPTR and TRACE_DATA0 - 2 and compared field by field.
// Tests (+TEST=<name>, +SEED=<n>, +WATCHDOG=<cycles>):
//   queue   several sources of one class in one cycle (the lowest kept, the others dropped),
//           every class firing so that class registers are full (dropped), event storms;
//   stop    fills in stop mode: TRACE_COUNT stops at the depth, FULL, one trace-full pulse per
//           CLEAR, events refused when full not counted; then wrap mode without a CLEAR;
//   wrap    wrap mode over several depths: WRAPPED, TRACE_WPTR as the oldest entry, the read
//           pointer wrapping through TRACE_DATA2 reads, one pulse;
//   filter  random kind and ring filters (strobes per byte, bits 15:10 and 31:24 written);
//   random  all of it at random, with resets, CLEARs, EN and WRAP changes, unmapped,
//           misaligned and read-only accesses;
//   sat     an event storm until TRACE_DROPPED saturates at 2^32 - 1 and stays there.
// Each test fails unless its events happened (drops of both causes, fills, pulses, entries
// compared, saturation).
// Latency: none (testbench). Handshakes: the window request and its answer one cycle later.
module tb_dbg_trace #(
    parameter  int unsigned NCLS      = 11,
    parameter  int unsigned NUM_RINGS = 8,
    parameter  int unsigned DEPTH     = 2048,
    localparam int          PtrW      = $clog2(DEPTH)
);
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_dbg_pkg::*;

  localparam int unsigned Kinds = 10;  // event kinds of the register map

  logic clk;
  logic rst_n;
  logic win_valid;
  vtm_reg_req_t req;
  vtm_reg_rsp_t rsp;
  logic [NCLS-1:0][NUM_RINGS-1:0] ev_valid;
  vtm_trc_evt_t [NCLS-1:0][NUM_RINGS-1:0] ev;
  logic trace_full;

  vtm_dbg_trace #(
      .NCLS     (NCLS),
      .NUM_RINGS(NUM_RINGS),
      .DEPTH    (DEPTH)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .win_valid_i (win_valid),
      .req_i       (req),
      .rsp_o       (rsp),
      .evt_valid_i (ev_valid),
      .evt_i       (ev),
      .trace_full_o(trace_full)
  );

  `include "dbg_tb_drv.svh"
  `include "dbg_trace_model.svh"

dbg_tb_drv drv;
  dbg_trace_model model;
  int unsigned checks;
  // Event knobs: mode 0 random (each source with src_pm per mille, and with burst_pm per mille
  // a cycle in which one class fires all its sources), 1 storm (every source every cycle, the
  // fields left as they are), 2 none.
  int unsigned ev_mode;
  int unsigned src_pm;
  int unsigned burst_pm;
  // One-cycle pattern: class shot_cls fires the sources in shot_mask in the next cycle.
  int unsigned shot_cls;
  logic [NUM_RINGS-1:0] shot_mask;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The test sequence pushes items (dbg_tb_drv; IT_KNOBS: new event knobs, IT_AUX: a one-cycle
  // event pattern in the next cycle); the driver below takes them.
  bit reset_first;
  bit started;

  function automatic vtm_trc_evt_t rnd_evt(int unsigned r);
    vtm_trc_evt_t e;
    e.kind = vtm_trc_kind_e'(drv.rnd() % Kinds);
    e.ring = RING_W'((drv.rnd() % 10 == 0) ? drv.rnd() % NUM_RINGS : r);
    e.engine = 1'(drv.rnd());
    e.tag = TRC_TAG_W'(drv.rnd());
    e.arg = TRC_ARG_W'(drv.rnd());
    return e;
  endfunction

  // Events of this cycle.
  function automatic void gen_events();
    ev_valid = '0;
    if (ev_mode == 1) begin
      ev_valid = '1;
    end else if (ev_mode == 0) begin
      for (int unsigned c = 0; c < NCLS; c++) begin
        for (int unsigned r = 0; r < NUM_RINGS; r++) begin
          if (drv.rnd() % 1000 < src_pm) begin
            ev_valid[c][r] = 1'b1;
            ev[c][r] = rnd_evt(r);
          end
        end
      end
      if (burst_pm != 0 && drv.rnd() % 1000 < burst_pm) begin
        int unsigned c = drv.rnd() % NCLS;
        for (int unsigned r = 0; r < NUM_RINGS; r++) begin
          ev_valid[c][r] = 1'b1;
          ev[c][r] = rnd_evt(r);
        end
      end
    end
    if (shot_cls < NCLS) begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        if (shot_mask[r]) begin
          ev_valid[shot_cls][r] = 1'b1;
          ev[shot_cls][r] = rnd_evt(r);
        end
      end
    end
  endfunction

  function automatic void check_outputs();
    if (trace_full !== model.pulse) begin
      drv.fail($sformatf("trace_full_o %b, model %b", trace_full, model.pulse));
    end
    if (model.rsp_due) begin
      checks++;
      drv.check_answer(req, rsp, model.rsp_data, model.rsp_err, model.rsp_data_known);
    end
  endfunction

  // Driver: after each falling edge, the outputs of the cycle are checked, the inputs of the
  // cycle driven and the model stepped.
  always @(negedge clk) begin
    if (started) begin
      if (!rst_n && drv.reset_left == 0) rst_n = 1'b1;
      drv.cycle_items();
      if (drv.knob_new) begin
        ev_mode  = drv.knob[0];
        src_pm   = drv.knob[1];
        burst_pm = drv.knob[2];
      end
      if (drv.aux_new) begin
        shot_cls  = drv.aux[0];
        shot_mask = NUM_RINGS'(drv.aux[1]);
      end
      if (drv.req_new) req = drv.req;
      if (drv.reset_new) begin
        reset_first = 1'b1;
        rst_n = 1'b0;
        model.reset();
      end
      drv.tick();
      if (drv.in_reset()) begin
        if (trace_full !== 1'b0 && !reset_first) drv.fail("trace_full_o not 0 in reset");
        reset_first = 1'b0;
        win_valid   = 1'b0;
        gen_events();
        shot_cls = NCLS;
      end else begin
        check_outputs();
        win_valid = drv.req_new;
        gen_events();
        shot_cls = NCLS;
        model.step(drv.req_new, req, ev_valid, ev);
      end
    end
  end

  function automatic void knobs(int unsigned mode, int unsigned src_p, int unsigned burst_p);
    drv.push(IT_KNOBS, 0, mode, src_p, burst_p);
  endfunction

  function automatic void shot(int unsigned cls, int unsigned mask);
    drv.push(IT_AUX, 0, cls, mask);
  endfunction

  task automatic drain();
    while (drv.busy()) @(negedge clk);
    @(negedge clk);
  endtask

  // Status registers.
  function automatic void read_status();
    drv.rd(12'h800);
    drv.rd(12'h804);
    drv.rd(12'h808);
    drv.rd(12'h80C);
    drv.rd(12'h810);
    drv.rd(12'h814);
    drv.rd(12'h818);
  endfunction

  // Trace read-out (register map, "Trace read-out"): EN 0, the queue empties, then every
  // stored entry from the oldest. Events keep coming (not recorded).
  task automatic readout();
    int unsigned oldest;
    int unsigned n;
    drv.wr(12'h800, {30'b0, model.wrap, 1'b0});
    drv.idle(NCLS + 4);
    drain();
    read_status();
    drain();
    oldest = model.wrapped ? model.wptr : 0;
    n = model.count;
    drv.wr(12'h818, oldest);
    for (int unsigned i = 0; i < n; i++) begin
      drv.rd(12'h820);
      drv.rd(12'h824);
      drv.rd(12'h828);
      if (drv.items.size() > 96) drain();
    end
    read_status();
    drain();
  endtask

  task automatic run_for(int unsigned n);
    for (int unsigned i = 0; i < n; i += 16) begin
      if (drv.rnd() % 3 == 0) begin
        drv.rd(12'h80C + 4 * (drv.rnd() % 3));
      end
      drv.idle(16);
      drain();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  task automatic test_queue();
    knobs(2, 0, 0);
    drv.wr(12'h804, 32'h00FF_03FF);
    drv.wr(12'h800, 32'h3);  // wrap mode: the queue keeps taking events at any depth
    // Several sources of one class in one cycle, apart, so the register is empty.
    for (int unsigned k = 0; k < 60; k++) begin
      int unsigned mask = drv.rnd() & ((1 << NUM_RINGS) - 1);
      if (NUM_RINGS > 1 && $countones(mask) < 2) mask = 3 << (drv.rnd() % (NUM_RINGS - 1));
      shot(drv.rnd() % NCLS, mask);
      drv.idle(NCLS + 4);
      drv.rd(12'h814);
    end
    // The same class in back-to-back cycles while every class is busy: full registers.
    knobs(0, 200, 0);
    run_for(400);
    knobs(0, 30, 100);
    run_for(400);
    knobs(1, 0, 0);
    drv.idle(40);
    knobs(0, 100, 50);
    run_for(200);
    knobs(2, 0, 0);
    readout();
    drv.wr(12'h800, 32'h4);
    read_status();
    drain();
    if (model.n_drop_multi == 0) drv.fail("no event dropped for another source of its class");
    if (model.n_drop_full == 0) drv.fail("no event dropped for a full class register");
  endtask

  task automatic fill_stop();
    knobs(0, 1000 / (NCLS * NUM_RINGS) + 1, 5);
    while (model.count < DEPTH) run_for(64);
    run_for(2 * DEPTH + 100);
    knobs(2, 0, 0);
    read_status();
    readout();
  endtask

  task automatic test_stop();
    drv.wr(12'h804, 32'h00FF_FFFF);
    drv.wr(12'h800, 32'h1);
    fill_stop();
    // Recording again without a CLEAR (still full): nothing taken; then wrap mode.
    drv.wr(12'h800, 32'h1);
    knobs(0, 50, 20);
    run_for(200);
    drv.wr(12'h800, 32'h3);
    run_for(DEPTH / 2 + 50);
    knobs(2, 0, 0);
    readout();
    // CLEAR, fill again in stop mode with EN toggled on the way.
    drv.wr(12'h800, 32'h5);
    knobs(0, 1000 / (NCLS * NUM_RINGS) + 1, 5);
    run_for(DEPTH / 4);
    drv.wr(12'h800, 32'h0);
    run_for(64);
    drv.wr(12'h800, 32'h1);
    fill_stop();
    drain();
    if (model.n_pulses != 2)
      drv.fail($sformatf("%0d trace-full pulses, 2 expected", model.n_pulses));
    if (model.n_refused == 0) drv.fail("no event refused by a full trace");
    if (model.n_overwrite == 0) drv.fail("no entry overwritten in wrap mode");
    if (model.n_data < 2 * DEPTH) drv.fail($sformatf("%0d entries compared", model.n_data));
  endtask

  task automatic test_wrap();
    drv.wr(12'h804, 32'h00FF_FFFF);
    drv.wr(12'h800, 32'h3);
    knobs(0, 1000 / (NCLS * NUM_RINGS) + 1, 10);
    while (model.n_written < 3 * DEPTH + DEPTH / 2) run_for(64);
    knobs(2, 0, 0);
    readout();
    // Read on past the end: the pointer wraps at the depth.
    for (int unsigned i = 0; i < 6; i++) drv.rd(12'h828);
    drv.rd(12'h818);
    // CLEAR and a partial fill of single events: WRAPPED 0, oldest entry 0.
    drv.wr(12'h800, 32'h7);
    for (int unsigned i = 0; i < DEPTH / 2; i++) begin
      shot(drv.rnd() % NCLS, 1 << (drv.rnd() % NUM_RINGS));
      drv.idle(1 + drv.rnd() % 3);
    end
    readout();
    drain();
    if (model.n_pulses != 1)
      drv.fail($sformatf("%0d trace-full pulses, 1 expected", model.n_pulses));
    if (model.n_overwrite < 2 * DEPTH) drv.fail("fewer than two depths overwritten");
  endtask

  task automatic test_filter();
    for (int unsigned k = 0; k < 12; k++) begin
      logic [31:0] f = drv.rnd();
      drv.wr(12'h804, f, 4'(drv.rnd()));
      drv.wr(12'h800, (k % 2 == 0) ? 32'h5 : 32'h7);  // CLEAR, EN, stop or wrap mode
      knobs(0, 40, 20);
      run_for(256);
      knobs(2, 0, 0);
      readout();
    end
    drain();
    if (model.n_filtered == 0) drv.fail("no event filtered");
  endtask

  task automatic test_random(int unsigned n);
    int unsigned resets = 0;
    drv.wr(12'h800, 32'h1);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned c = drv.rnd() % 1000;
      if (c < 100) knobs(drv.rnd() % 8 == 0 ? 1 : 0, drv.rnd() % 300, drv.rnd() % 200);
      else if (c < 300) drv.rd(12'h800 + 4 * (drv.rnd() % 12));
      else if (c < 420) drv.rd(12'h820 + 4 * (drv.rnd() % 3));
      else if (c < 450) drv.wr(12'h818, drv.rnd(), 4'(drv.rnd()));
      else if (c < 480) drv.wr(12'h800, drv.rnd() & 32'h3, 4'(drv.rnd()));
      else if (c < 490) drv.wr(12'h800, drv.rnd(), 4'(drv.rnd()));
      else if (c < 520) drv.wr(12'h804, drv.rnd(), 4'(drv.rnd()));
      else if (c < 540) drv.wr(12'h800 + 4 * (drv.rnd() % 12), drv.rnd(), 4'(drv.rnd()));
      else if (c < 560) drv.rd(12'h800 + (drv.rnd() % 1024));
      else if (c < 570) drv.wr(12'h800 + (drv.rnd() % 1024), drv.rnd(), 4'(drv.rnd()));
      else if (c < 572) begin
        drv.do_reset(1 + drv.rnd() % 3);
        resets++;
        drv.wr(12'h800, 32'h1 | (drv.rnd() & 32'h2));
      end else if (c < 575) begin
        knobs(2, 0, 0);
        readout();
        drv.wr(12'h800, 32'h1 | (drv.rnd() & 32'h6));
      end else drv.idle(1 + drv.rnd() % 8);
      if (drv.items.size() > 64) drain();
    end
    knobs(2, 0, 0);
    readout();
    drain();
    if (resets == 0) drv.fail("no reset");
    if (model.n_clears == 0) drv.fail("no CLEAR");
    if (model.n_drop_full == 0 || model.n_drop_multi == 0) drv.fail("no drops of both causes");
  endtask

  // Every source of every class every cycle, every event passing: NCLS * NUM_RINGS - 1 drops a
  // cycle until TRACE_DROPPED saturates.
  task automatic test_sat();
    int unsigned period = 1 << 20;
    for (int unsigned c = 0; c < NCLS; c++) begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) ev[c][r] = rnd_evt(r);
    end
    drv.wr(12'h804, 32'h00FF_FFFF);
    drv.wr(12'h800, 32'h3);
    knobs(1, 0, 0);
    while (model.n_sat_cycles < 1000) begin
      drv.rd(12'h814);
      drv.idle(period);
      drain();
    end
    drv.rd(12'h814);
    drv.idle(5000);
    drv.rd(12'h814);
    read_status();
    drv.wr(12'h800, 32'h4);  // CLEAR: 0
    drv.rd(12'h814);
    knobs(2, 0, 0);
    drv.idle(8);
    drv.rd(12'h814);
    drain();
    if (model.n_sat_cycles < 6000) drv.fail("TRACE_DROPPED did not saturate");
  endtask

  initial begin
    started = 1'b0;
    checks = 0;
    shot_cls = NCLS;
    shot_mask = '0;
    ev_mode = 2;
    src_pm = 0;
    burst_pm = 0;
    drv = new("tb_dbg_trace", 2_000_000);
    if ($bits(vtm_trc_entry_t) != 76) begin
      drv.fail($sformatf("package: trace entry of %0d bits, register map 76", $bits(vtm_trc_entry_t)
               ));
    end
    model = new();
    win_valid = 1'b0;
    req = '0;
    ev_valid = '0;
    ev = '0;
    // Reset from time 0 for three cycles.
    rst_n = 1'b0;
    drv.reset_left = 3;
    reset_first = 1'b1;
    started = 1'b1;
    case (drv.test_name)
      "queue": test_queue();
      "stop": test_stop();
      "wrap": test_wrap();
      "filter": test_filter();
      "random": test_random(30000);
      "sat": test_sat();
      default: drv.fail($sformatf("unknown test %s", drv.test_name));
    endcase
    drv.idle(4);
    drain();
    $display("tb_dbg_trace %s: %0d cycles, %0d answers checked, %0d entries compared,",
             drv.test_name, drv.cycle, checks, model.n_data);
    $display("  events passed %0d, dropped %0d (other source) + %0d (class register full),",
             model.n_passed, model.n_drop_multi, model.n_drop_full);
    $display("  not recorded %0d (filter) %0d (EN 0) %0d (full), RAM writes %0d, overwrites %0d,",
             model.n_filtered, model.n_off, model.n_refused, model.n_written, model.n_overwrite);
    $display("  discarded %0d, trace-full pulses %0d, CLEARs %0d, cycles saturated %0d",
             model.n_discarded, model.n_pulses, model.n_clears, model.n_sat_cycles);
    if (checks == 0) drv.fail("no answer checked");
    if (drv.test_name != "sat" && model.n_data == 0) drv.fail("no entry compared");
    drv.finish();
  end

endmodule
