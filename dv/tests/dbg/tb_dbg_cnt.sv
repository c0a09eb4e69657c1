// tb_dbg_cnt: self-checking unit testbench of vtm_dbg_cnt, the performance counter bank
//   (doc/units/vtm_dbg.rst, "Counter bank"; doc/registers.rst, "Performance counters").
// Function: drives the window request (as vtm_dbg does: only offsets 0x400 - 0x7FC, one cycle
//   each, at least two cycles apart as behind the APB crossing) and every counter's increment
//   directly, and compares every answer (read data, PSLVERR) and cnt_ovf_o in every cycle with
//   dbg_cnt_model, written from the register map.
// Tests (+TEST=<name>, +SEED=<n>, +WATCHDOG=<cycles>):
//   map     reset values, every offset of the window (aligned and not, mapped and not) read and
//           written with random strobes, freeze (RUN = 0) under increments, CLEAR;
//   ovf     every counter preloaded near 2^32 and overflowed by increments of 1 and of the
//           largest increment, flags, wrap, pulse; in the cycle of a carry: a W1C of the flag
//           (stays set), a CLEAR (flag 0) and a write of the counter (no carry); CLEAR with RUN;
//   random  random traffic, preloads near 2^32, random strobes, CLEAR, RUN, resets.
// Each test fails unless its events happened (carries of every counter, the same-cycle cases).
// Latency: none (testbench). Handshakes: the window request and its answer one cycle later.
module tb_dbg_cnt #(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned NUM_RINGS = 8
);
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_dbg_pkg::*;

  logic clk;
  logic rst_n;
  logic win_valid;
  vtm_reg_req_t req;
  vtm_reg_rsp_t rsp;
  logic [CNT_NUM-1:0][CNT_INC_W-1:0] inc;
  logic cnt_ovf;

  vtm_dbg_cnt #(
      .NUM_QR   (NUM_QR),
      .NUM_LANES(NUM_LANES),
      .NUM_RINGS(NUM_RINGS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .win_valid_i(win_valid),
      .req_i      (req),
      .rsp_o      (rsp),
      .inc_i      (inc),
      .cnt_ovf_o  (cnt_ovf)
  );

  `include "dbg_tb_drv.svh"
  `include "dbg_cnt_model.svh"

dbg_tb_drv drv;
  dbg_cnt_model model;
  int unsigned checks;
  // Increment knobs: per mille of counters with an increment each cycle, per mille of those
  // with a random multi-bit increment (else 1), the largest increment forced (per mille).
  int unsigned inc_pm;
  int unsigned wide_pm;
  int unsigned max_pm;
  // Forced increment of one counter in the next cycle (idx NCnt: none).
  int unsigned force_idx;
  int unsigned force_val;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The test sequence pushes items (dbg_tb_drv; IT_KNOBS: new increment knobs, IT_AUX: an
  // increment of one counter in the next cycle); the driver below takes them.
  bit reset_first;  // the first cycle of a reset (asserted at this falling edge)
  bit started;  // the test sequence has begun

  // Outputs of this cycle against the model.
  function automatic void check_outputs();
    if (cnt_ovf !== model.pulse) begin
      drv.fail($sformatf("cnt_ovf_o %b, model %b", cnt_ovf, model.pulse));
    end
    if (model.rsp_due) begin
      checks++;
      drv.check_answer(req, rsp, model.rsp_data, model.rsp_err, 1'b1);
    end
  endfunction

  function automatic logic [CNT_NUM-1:0][CNT_INC_W-1:0] gen_inc();
    logic [CNT_NUM-1:0][CNT_INC_W-1:0] v;
    for (int unsigned i = 0; i < CNT_NUM; i++) begin
      v[i] = '0;
      if (drv.rnd() % 1000 < inc_pm) begin
        if (drv.rnd() % 1000 < max_pm) v[i] = '1;
        else if (drv.rnd() % 1000 < wide_pm) v[i] = CNT_INC_W'(drv.rnd());
        else v[i] = 1;
      end
    end
    if (force_idx < CNT_NUM) v[force_idx] = CNT_INC_W'(force_val);
    return v;
  endfunction

  // Driver: after each falling edge, the outputs of the cycle are checked, the inputs of the
  // cycle driven and the model stepped.
  always @(negedge clk) begin
    if (started) begin
      // A reset ends at the falling edge after its last cycle (never in the edge that starts it).
      if (!rst_n && drv.reset_left == 0) rst_n = 1'b1;
      drv.cycle_items();
      if (drv.knob_new) begin
        inc_pm  = drv.knob[0];
        wide_pm = drv.knob[1];
        max_pm  = drv.knob[2];
      end
      if (drv.aux_new) begin
        force_idx = drv.aux[0];
        force_val = drv.aux[1];
      end
      if (drv.req_new) req = drv.req;
      if (drv.reset_new) begin
        reset_first = 1'b1;
        rst_n = 1'b0;
        model.reset();
      end
      drv.tick();
      if (drv.in_reset()) begin
        // In reset: the registered output is 0; nothing is requested.
        if (cnt_ovf !== 1'b0 && !reset_first) drv.fail("cnt_ovf_o not 0 in reset");
        reset_first = 1'b0;
        win_valid = 1'b0;
        inc = gen_inc();
      end else begin
        check_outputs();
        win_valid = drv.req_new;
        inc = gen_inc();
        force_idx = CNT_NUM;
        model.step(drv.req_new, req, inc);
      end
    end
  end

  function automatic void knobs(int unsigned inc_p, int unsigned wide_p, int unsigned max_p);
    drv.push(IT_KNOBS, 0, inc_p, wide_p, max_p);
  endfunction

  function automatic void force_inc(int unsigned idx, int unsigned val);
    drv.push(IT_AUX, 0, idx, val);
  endfunction

  // Waits until every pushed item has been driven.
  task automatic drain();
    while (drv.busy()) @(negedge clk);
    @(negedge clk);
  endtask

  // Every counter and flag register read.
  function automatic void read_all();
    for (int unsigned i = 0; i < dbg_cnt_model::NCnt; i++) drv.rd(12'h500 + 4 * i);
    drv.rd(12'h410);
    drv.rd(12'h414);
    drv.rd(12'h418);
    drv.rd(12'h400);
  endfunction

  function automatic int unsigned mapped_count();
    int unsigned n = 0;
    for (int unsigned i = 0; i < dbg_cnt_model::NCnt; i++) n += model.mapped(i);
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests (the sequences push items; the coverage checks wait for the driver)
  // ---------------------------------------------------------------------------------------------
  task automatic test_map();
    knobs(300, 200, 10);
    // Reset values, with increments offered (RUN is 0 after reset).
    read_all();
    // Every offset of the window, aligned and not.
    for (int unsigned a = 12'h400; a < 12'h800; a++) drv.rd(a);
    // Writes with random strobes at every aligned offset but CNT_CTRL, each value read back.
    for (int unsigned a = 12'h404; a < 12'h800; a += 4) begin
      drv.wr(a, drv.rnd(), 4'(drv.rnd()));
      drv.rd(a);
    end
    // Misaligned writes change nothing.
    for (int unsigned i = 0; i < 64; i++) begin
      int unsigned a = 12'h400 + (drv.rnd() % 1024);
      if (a % 4 == 0) a += 1 + drv.rnd() % 3;
      drv.wr(a, drv.rnd());
    end
    read_all();
    // Run, freeze, run, clear.
    drv.wr(12'h400, 32'h1);
    drv.idle(50);
    read_all();
    drv.wr(12'h400, 32'h0);
    drv.idle(50);
    read_all();
    drv.wr(12'h400, 32'h1, 4'he);  // byte 0 not written: RUN stays 0
    drv.idle(20);
    drv.rd(12'h400);
    read_all();
    drv.wr(12'h400, 32'h3);  // CLEAR and RUN in one write
    drv.idle(10);
    read_all();
    drv.wr(12'h400, 32'h2);  // CLEAR, RUN 0
    drv.idle(10);
    read_all();
    drain();
    if (model.n_frozen == 0) drv.fail("no increment offered while RUN was 0");
  endtask

  task automatic test_ovf();
    int unsigned  idx[$];
    vtm_reg_req_t r;
    for (int unsigned i = 0; i < dbg_cnt_model::NCnt; i++) if (model.mapped(i)) idx.push_back(i);
    // Phase 1: every counter preloaded near 2^32, increments of 1 and wide ones; RUN.
    knobs(0, 0, 0);
    foreach (idx[k]) drv.wr(12'h500 + 4 * idx[k], 32'hFFFF_FFFF - (drv.rnd() % 24));
    drv.wr(12'h400, 32'h1);
    knobs(700, 300, 50);
    drv.idle(200);
    read_all();
    // Phase 2: W1C of a flag in the cycle in which its counter carries (the flag stays set);
    // read; then the flag cleared alone.
    knobs(0, 0, 0);
    foreach (idx[k]) begin
      int unsigned i = idx[k];
      drv.wr(12'h500 + 4 * i, 32'hFFFF_FFFF);
      force_inc(i, 1);
      drv.request(1'b1, 12'h410 + 4 * (i / 32), 32'h1 << (i % 32), 4'hF, 1'b1);
      drv.idle(1);
      drv.rd(12'h410 + 4 * (i / 32));
      drv.wr(12'h410 + 4 * (i / 32), 32'h1 << (i % 32));
      drv.rd(12'h410 + 4 * (i / 32));
    end
    // Phase 3: a write of the counter in the cycle in which its increment would carry (no
    // flag), and a CLEAR in such a cycle (everything 0).
    foreach (idx[k]) begin
      int unsigned i = idx[k];
      if (k % 4 != 0 && k != idx.size() - 1) continue;
      drv.wr(12'h500 + 4 * i, 32'hFFFF_FFFF);
      force_inc(i, 1 + drv.rnd() % 255);
      drv.request(1'b1, 12'h500 + 4 * i, drv.rnd(), 4'(drv.rnd()), 1'b1);
      drv.idle(1);
      drv.rd(12'h500 + 4 * i);
      drv.rd(12'h410 + 4 * (i / 32));
      drv.wr(12'h500 + 4 * i, 32'hFFFF_FFFF - (drv.rnd() % 2));
      force_inc(i, 2);
      drv.request(1'b1, 12'h400, (k % 8 == 0) ? 32'h3 : 32'h2, 4'h1, 1'b1);  // CLEAR, RUN 1 or 0
      drv.idle(1);
      drv.rd(12'h500 + 4 * i);
      drv.rd(12'h410 + 4 * (i / 32));
      drv.wr(12'h400, 32'h1);
    end
    // Phase 4: the largest increment from 2^32 - 1 - j on every counter at once.
    foreach (idx[k]) drv.wr(12'h500 + 4 * idx[k], 32'hFFFF_FFFF - (drv.rnd() % 300));
    knobs(1000, 0, 1000);
    drv.idle(4);
    knobs(0, 0, 0);
    read_all();
    drain();
    foreach (idx[k]) begin
      if (model.n_carry[idx[k]] < 2) begin
        drv.fail($sformatf("counter %0d carried %0d times", idx[k], model.n_carry[idx[k]]));
      end
    end
    if (model.n_w1c_same == 0) drv.fail("no W1C in a carry cycle");
    if (model.n_clear_carry == 0) drv.fail("no CLEAR in a carry cycle");
    if (model.n_wr_lost == 0) drv.fail("no counter write in an increment cycle");
  endtask

  task automatic test_random(int unsigned n);
    int unsigned resets = 0;
    knobs(400, 200, 20);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned c = drv.rnd() % 1000;
      int unsigned i = drv.rnd() % dbg_cnt_model::NCnt;
      if (c < 300) drv.rd(12'h500 + 4 * i);
      else if (c < 450)
        drv.wr(12'h500 + 4 * i, 32'hFFFF_FFFF - (drv.rnd() % 512), 4'(drv.rnd() | 1));
      else if (c < 500) drv.wr(12'h500 + 4 * i, drv.rnd(), 4'(drv.rnd()));
      else if (c < 600) drv.rd(12'h410 + 4 * (drv.rnd() % 3));
      else if (c < 650) drv.wr(12'h410 + 4 * (drv.rnd() % 3), drv.rnd(), 4'(drv.rnd()));
      else if (c < 700) drv.rd(12'h400);
      else if (c < 760) begin
        drv.wr(12'h400, 32'(drv.rnd() % 2) | ((drv.rnd() % 8 == 0) ? 32'h2 : 32'h0), 4'(drv.rnd()));
      end else if (c < 770) drv.rd(12'h400 + (drv.rnd() % 1024));
      else if (c < 775) drv.wr(12'h400 + (drv.rnd() % 1024), drv.rnd(), 4'(drv.rnd()));
      else if (c < 777) begin
        drv.do_reset(1 + drv.rnd() % 3);
        resets++;
        drv.wr(12'h400, 32'h1);
      end else drv.idle(1 + drv.rnd() % 8);
      if (drv.items.size() > 64) drain();
    end
    read_all();
    drain();
    if (resets == 0) drv.fail("no reset");
    if (model.n_w1c_same + model.n_ovf_clr == 0) drv.fail("no flag cleared");
  endtask

  initial begin
    started = 1'b0;
    checks = 0;
    force_idx = CNT_NUM;
    drv = new("tb_dbg_cnt", 2_000_000);
    if (CNT_NUM != dbg_cnt_model::NCnt || CNT_WIDTH != 32) begin
      drv.fail($sformatf(
               "package: CNT_NUM %0d CNT_WIDTH %0d, register map 88 and 32", CNT_NUM, CNT_WIDTH));
    end
    model = new(NUM_QR, NUM_LANES, NUM_RINGS);
    win_valid = 1'b0;
    req = '0;
    inc = '0;
    inc_pm = 300;
    wide_pm = 0;
    max_pm = 0;
    // Reset from time 0 for three cycles.
    rst_n = 1'b0;
    drv.reset_left = 3;
    reset_first = 1'b1;
    started = 1'b1;
    case (drv.test_name)
      "map": test_map();
      "ovf": test_ovf();
      "random": test_random(40000);
      default: drv.fail($sformatf("unknown test %s", drv.test_name));
    endcase
    drv.idle(4);
    drain();
    $display("tb_dbg_cnt %s: %0d cycles, %0d answers checked, %0d of %0d counters mapped,",
             drv.test_name, drv.cycle, checks, mapped_count(), dbg_cnt_model::NCnt);
    $display("  carries %0d, W1C in carry cycle %0d, CLEAR in carry cycle %0d, write over an",
             model.n_carry.sum(), model.n_w1c_same, model.n_clear_carry);
    $display("  increment %0d, frozen increments %0d, flags cleared %0d, counter reads %0d",
             model.n_wr_lost, model.n_frozen, model.n_ovf_clr, model.n_reads);
    if (checks == 0) drv.fail("no answer checked");
    drv.finish();
  end

endmodule
