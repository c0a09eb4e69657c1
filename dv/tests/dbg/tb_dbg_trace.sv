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

  localparam int unsigned MaxErrors = 20;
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

  `include "dbg_trace_model.svh"

dbg_trace_model model;
  int unsigned cycle;
  int unsigned watchdog;
  int unsigned errors;
  int unsigned rng_state;
  int unsigned checks;
  string test_name;
  // Event knobs: mode 0 random (each source with src_pm per mille, and with burst_pm per mille
  // a cycle in which one class fires all its sources), 1 storm (every source every cycle, the
  // fields left as they are), 2 none.
  int unsigned ev_mode;
  int unsigned src_pm;
  int unsigned burst_pm;
  // One-cycle pattern: class shot_cls fires the sources in shot_mask in the next cycle.
  int unsigned shot_cls;
  logic [NUM_RINGS-1:0] shot_mask;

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
      $fatal(1, "tb_dbg_trace: too many errors");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The test sequence pushes items; the driver below takes one per cycle.
  typedef enum int unsigned {
    IT_REQ,    // a request in one cycle
    IT_IDLE,   // n cycles without a request
    IT_KNOBS,  // new event knobs (takes no cycle)
    IT_SHOT,   // a one-cycle event pattern in the next cycle (takes no cycle)
    IT_RESET   // n cycles of reset
  } item_kind_e;
  typedef struct {
    item_kind_e   kind;
    vtm_reg_req_t req;
    int unsigned  n;
    int unsigned  a;
    int unsigned  b;
    int unsigned  c;
  } item_t;
  item_t items[$];
  int unsigned idle_left;
  int unsigned reset_left;
  bit reset_first;
  bit started;

  function automatic vtm_trc_evt_t rnd_evt(int unsigned r);
    vtm_trc_evt_t e;
    e.kind = vtm_trc_kind_e'(rnd() % Kinds);
    e.ring = RING_W'((rnd() % 10 == 0) ? rnd() % NUM_RINGS : r);
    e.engine = 1'(rnd());
    e.tag = TRC_TAG_W'(rnd());
    e.arg = TRC_ARG_W'(rnd());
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
          if (rnd() % 1000 < src_pm) begin
            ev_valid[c][r] = 1'b1;
            ev[c][r] = rnd_evt(r);
          end
        end
      end
      if (burst_pm != 0 && rnd() % 1000 < burst_pm) begin
        int unsigned c = rnd() % NCLS;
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
      fail($sformatf("trace_full_o %b, model %b", trace_full, model.pulse));
    end
    if (model.rsp_due) begin
      checks++;
      if (rsp.slverr !== model.rsp_err ||
          (model.rsp_data_known && rsp.rdata !== model.rsp_data)) begin
        fail($sformatf(
             "answer of 0x%03h (%s): data 0x%08h err %b, model 0x%08h err %b",
             req.addr,
             req.write ? "write" : "read",
             rsp.rdata,
             rsp.slverr,
             model.rsp_data,
             model.rsp_err
             ));
      end
    end
  endfunction

  // Driver: after each falling edge, the outputs of the cycle are checked, the inputs of the
  // cycle driven and the model stepped.
  always @(negedge clk) begin
    bit v;
    item_t it;
    v = 1'b0;
    if (!rst_n && reset_left == 0) rst_n = 1'b1;
    if (started && reset_left == 0 && idle_left == 0) begin
      while (items.size() > 0 && (items[0].kind == IT_KNOBS || items[0].kind == IT_SHOT)) begin
        if (items[0].kind == IT_KNOBS) begin
          ev_mode  = items[0].a;
          src_pm   = items[0].b;
          burst_pm = items[0].c;
        end else begin
          shot_cls  = items[0].a;
          shot_mask = NUM_RINGS'(items[0].b);
        end
        void'(items.pop_front());
      end
      if (items.size() > 0) begin
        it = items.pop_front();
        case (it.kind)
          IT_REQ: begin
            v   = 1'b1;
            req = it.req;
          end
          IT_IDLE: idle_left = it.n;
          IT_RESET: begin
            reset_left = it.n;
            reset_first = 1'b1;
            rst_n = 1'b0;
            model.reset();
          end
          default: ;
        endcase
      end
    end
    if (started) cycle++;
    if (cycle > watchdog) begin
      $display("ERROR (%s): watchdog, test not finished after %0d cycles", test_name, watchdog);
      $display("TEST FAILED");
      $fatal(1, "tb_dbg_trace: watchdog");
    end
    if (reset_left > 0) begin
      if (trace_full !== 1'b0 && !reset_first) fail("trace_full_o not 0 in reset");
      reset_first = 1'b0;
      reset_left--;
      win_valid = 1'b0;
      gen_events();
      shot_cls = NCLS;
    end else if (started) begin
      if (idle_left > 0) idle_left--;
      check_outputs();
      win_valid = v;
      gen_events();
      shot_cls = NCLS;
      model.step(v, req, ev_valid, ev);
    end
  end

  function automatic void push(item_kind_e k, vtm_reg_req_t r, int unsigned n, int unsigned a,
                               int unsigned b, int unsigned c);
    item_t it;
    it.kind = k;
    it.req = r;
    it.n = n;
    it.a = a;
    it.b = b;
    it.c = c;
    items.push_back(it);
  endfunction

  function automatic void idle(int unsigned n);
    if (n > 0) push(IT_IDLE, '0, n, 0, 0, 0);
  endfunction

  function automatic void knobs(int unsigned mode, int unsigned src_p, int unsigned burst_p);
    push(IT_KNOBS, '0, 0, mode, src_p, burst_p);
  endfunction

  function automatic void shot(int unsigned cls, int unsigned mask);
    push(IT_SHOT, '0, 0, cls, mask, 0);
  endfunction

  // A request, then one or two idle cycles (the answer is checked in the cycle after it; a
  // read of TRACE_DATA after a pointer change is at least two cycles later).
  function automatic void access (bit wr, int unsigned addr, logic [31:0] data, logic [3:0] strb);
    vtm_reg_req_t r;
    r.write = wr;
    r.addr  = APB_AW'(addr);
    r.wdata = data;
    r.strb  = wr ? strb : 4'h0;
    push(IT_REQ, r, 0, 0, 0, 0);
    idle(1 + rnd() % 2);
  endfunction

  function automatic void rd(int unsigned addr);
    access (1'b0, addr, rnd(), 4'h0);
  endfunction

  function automatic void wr(int unsigned addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    access (1'b1, addr, data, strb);
  endfunction

  function automatic void do_reset(int unsigned cycles);
    push(IT_RESET, '0, cycles, 0, 0, 0);
  endfunction

  task automatic drain();
    while (items.size() > 0 || idle_left > 0 || reset_left > 0) @(negedge clk);
    @(negedge clk);
  endtask

  // Status registers.
  function automatic void read_status();
    rd(12'h800);
    rd(12'h804);
    rd(12'h808);
    rd(12'h80C);
    rd(12'h810);
    rd(12'h814);
    rd(12'h818);
  endfunction

  // Trace read-out (register map, "Trace read-out"): EN 0, the queue empties, then every
  // stored entry from the oldest. Events keep coming (not recorded).
  task automatic readout();
    int unsigned oldest;
    int unsigned n;
    wr(12'h800, {30'b0, model.wrap, 1'b0});
    idle(NCLS + 4);
    drain();
    read_status();
    drain();
    oldest = model.wrapped ? model.wptr : 0;
    n = model.count;
    wr(12'h818, oldest);
    for (int unsigned i = 0; i < n; i++) begin
      rd(12'h820);
      rd(12'h824);
      rd(12'h828);
      if (items.size() > 96) drain();
    end
    read_status();
    drain();
  endtask

  task automatic run_for(int unsigned n);
    for (int unsigned i = 0; i < n; i += 16) begin
      if (rnd() % 3 == 0) begin
        rd(12'h80C + 4 * (rnd() % 3));
      end
      idle(16);
      drain();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  task automatic test_queue();
    knobs(2, 0, 0);
    wr(12'h804, 32'h00FF_03FF);
    wr(12'h800, 32'h3);  // wrap mode: the queue keeps taking events at any depth
    // Several sources of one class in one cycle, apart, so the register is empty.
    for (int unsigned k = 0; k < 60; k++) begin
      int unsigned mask = rnd() & ((1 << NUM_RINGS) - 1);
      if (NUM_RINGS > 1 && $countones(mask) < 2) mask = 3 << (rnd() % (NUM_RINGS - 1));
      shot(rnd() % NCLS, mask);
      idle(NCLS + 4);
      rd(12'h814);
    end
    // The same class in back-to-back cycles while every class is busy: full registers.
    knobs(0, 200, 0);
    run_for(400);
    knobs(0, 30, 100);
    run_for(400);
    knobs(1, 0, 0);
    idle(40);
    knobs(0, 100, 50);
    run_for(200);
    knobs(2, 0, 0);
    readout();
    wr(12'h800, 32'h4);
    read_status();
    drain();
    if (model.n_drop_multi == 0) fail("no event dropped for another source of its class");
    if (model.n_drop_full == 0) fail("no event dropped for a full class register");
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
    wr(12'h804, 32'h00FF_FFFF);
    wr(12'h800, 32'h1);
    fill_stop();
    // Recording again without a CLEAR (still full): nothing taken; then wrap mode.
    wr(12'h800, 32'h1);
    knobs(0, 50, 20);
    run_for(200);
    wr(12'h800, 32'h3);
    run_for(DEPTH / 2 + 50);
    knobs(2, 0, 0);
    readout();
    // CLEAR, fill again in stop mode with EN toggled on the way.
    wr(12'h800, 32'h5);
    knobs(0, 1000 / (NCLS * NUM_RINGS) + 1, 5);
    run_for(DEPTH / 4);
    wr(12'h800, 32'h0);
    run_for(64);
    wr(12'h800, 32'h1);
    fill_stop();
    drain();
    if (model.n_pulses != 2) fail($sformatf("%0d trace-full pulses, 2 expected", model.n_pulses));
    if (model.n_refused == 0) fail("no event refused by a full trace");
    if (model.n_overwrite == 0) fail("no entry overwritten in wrap mode");
    if (model.n_data < 2 * DEPTH) fail($sformatf("%0d entries compared", model.n_data));
  endtask

  task automatic test_wrap();
    wr(12'h804, 32'h00FF_FFFF);
    wr(12'h800, 32'h3);
    knobs(0, 1000 / (NCLS * NUM_RINGS) + 1, 10);
    while (model.n_written < 3 * DEPTH + DEPTH / 2) run_for(64);
    knobs(2, 0, 0);
    readout();
    // Read on past the end: the pointer wraps at the depth.
    for (int unsigned i = 0; i < 6; i++) rd(12'h828);
    rd(12'h818);
    // CLEAR and a partial fill of single events: WRAPPED 0, oldest entry 0.
    wr(12'h800, 32'h7);
    for (int unsigned i = 0; i < DEPTH / 2; i++) begin
      shot(rnd() % NCLS, 1 << (rnd() % NUM_RINGS));
      idle(1 + rnd() % 3);
    end
    readout();
    drain();
    if (model.n_pulses != 1) fail($sformatf("%0d trace-full pulses, 1 expected", model.n_pulses));
    if (model.n_overwrite < 2 * DEPTH) fail("fewer than two depths overwritten");
  endtask

  task automatic test_filter();
    for (int unsigned k = 0; k < 12; k++) begin
      logic [31:0] f = rnd();
      wr(12'h804, f, 4'(rnd()));
      wr(12'h800, (k % 2 == 0) ? 32'h5 : 32'h7);  // CLEAR, EN, stop or wrap mode
      knobs(0, 40, 20);
      run_for(256);
      knobs(2, 0, 0);
      readout();
    end
    drain();
    if (model.n_filtered == 0) fail("no event filtered");
  endtask

  task automatic test_random(int unsigned n);
    int unsigned resets = 0;
    wr(12'h800, 32'h1);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned c = rnd() % 1000;
      if (c < 100) knobs(rnd() % 8 == 0 ? 1 : 0, rnd() % 300, rnd() % 200);
      else if (c < 300) rd(12'h800 + 4 * (rnd() % 12));
      else if (c < 420) rd(12'h820 + 4 * (rnd() % 3));
      else if (c < 450) wr(12'h818, rnd(), 4'(rnd()));
      else if (c < 480) wr(12'h800, rnd() & 32'h3, 4'(rnd()));
      else if (c < 490) wr(12'h800, rnd(), 4'(rnd()));
      else if (c < 520) wr(12'h804, rnd(), 4'(rnd()));
      else if (c < 540) wr(12'h800 + 4 * (rnd() % 12), rnd(), 4'(rnd()));
      else if (c < 560) rd(12'h800 + (rnd() % 1024));
      else if (c < 570) wr(12'h800 + (rnd() % 1024), rnd(), 4'(rnd()));
      else if (c < 572) begin
        do_reset(1 + rnd() % 3);
        resets++;
        wr(12'h800, 32'h1 | (rnd() & 32'h2));
      end else if (c < 575) begin
        knobs(2, 0, 0);
        readout();
        wr(12'h800, 32'h1 | (rnd() & 32'h6));
      end else idle(1 + rnd() % 8);
      if (items.size() > 64) drain();
    end
    knobs(2, 0, 0);
    readout();
    drain();
    if (resets == 0) fail("no reset");
    if (model.n_clears == 0) fail("no CLEAR");
    if (model.n_drop_full == 0 || model.n_drop_multi == 0) fail("no drops of both causes");
  endtask

  // Every source of every class every cycle, every event passing: NCLS * NUM_RINGS - 1 drops a
  // cycle until TRACE_DROPPED saturates.
  task automatic test_sat();
    int unsigned period = 1 << 20;
    for (int unsigned c = 0; c < NCLS; c++) begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) ev[c][r] = rnd_evt(r);
    end
    wr(12'h804, 32'h00FF_FFFF);
    wr(12'h800, 32'h3);
    knobs(1, 0, 0);
    while (model.n_sat_cycles < 1000) begin
      rd(12'h814);
      idle(period);
      drain();
    end
    rd(12'h814);
    idle(5000);
    rd(12'h814);
    read_status();
    wr(12'h800, 32'h4);  // CLEAR: 0
    rd(12'h814);
    knobs(2, 0, 0);
    idle(8);
    rd(12'h814);
    drain();
    if (model.n_sat_cycles < 6000) fail("TRACE_DROPPED did not saturate");
  endtask

  initial begin
    errors = 0;
    started = 1'b0;
    cycle = 0;
    checks = 0;
    idle_left = 0;
    shot_cls = NCLS;
    shot_mask = '0;
    ev_mode = 2;
    src_pm = 0;
    burst_pm = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", rng_state)) rng_state = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 2_000_000;
    rng_state = rng_state * 2654435761 + 12345;
    if (rng_state == 0) rng_state = 1;
    if ($bits(vtm_trc_entry_t) != 76) begin
      fail($sformatf("package: trace entry of %0d bits, register map 76", $bits(vtm_trc_entry_t)));
    end
    model = new();
    win_valid = 1'b0;
    req = '0;
    ev_valid = '0;
    ev = '0;
    // Reset from time 0 for three cycles.
    rst_n = 1'b0;
    reset_left = 3;
    reset_first = 1'b1;
    started = 1'b1;
    case (test_name)
      "queue": test_queue();
      "stop": test_stop();
      "wrap": test_wrap();
      "filter": test_filter();
      "random": test_random(30000);
      "sat": test_sat();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(4);
    drain();
    $display("tb_dbg_trace %s: %0d cycles, %0d answers checked, %0d entries compared,", test_name,
             cycle, checks, model.n_data);
    $display("  events passed %0d, dropped %0d (other source) + %0d (class register full),",
             model.n_passed, model.n_drop_multi, model.n_drop_full);
    $display("  not recorded %0d (filter) %0d (EN 0) %0d (full), RAM writes %0d, overwrites %0d,",
             model.n_filtered, model.n_off, model.n_refused, model.n_written, model.n_overwrite);
    $display("  discarded %0d, trace-full pulses %0d, CLEARs %0d, cycles saturated %0d",
             model.n_discarded, model.n_pulses, model.n_clears, model.n_sat_cycles);
    if (checks == 0) fail("no answer checked");
    if (test_name != "sat" && model.n_data == 0) fail("no entry compared");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
