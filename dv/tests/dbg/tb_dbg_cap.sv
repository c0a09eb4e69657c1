// tb_dbg_cap: self-checking unit testbench of vtm_dbg_cap, the capture and its register window
//   (doc/units/vtm_dbg.rst, "Capture"; doc/registers.rst, "Capture").
// Function: drives the window request (as vtm_dbg does: only offsets 0xC00 - 0xFFF, one cycle
//   each, at least two cycles apart as behind the APB crossing), the distributor's vector (one
//   lane valid at most per cycle), the lanes' outputs and survivor lists and the context tag
//   table directly, and compares every answer (read data, PSLVERR) with dbg_cap_model, written
//   from the register map. Vectors that match the armed values, and near misses in one field,
//   are sent on purpose; the lane outputs carry the captured sequence number on the captured
//   lane and on others.
// Tests (+TEST=<name>, +SEED=<n>, +WATCHDOG=<cycles>):
//   directed  arm, match, output, read-out of every word; a near miss in each field; a CAP_CTRL
//             write in the cycle of each match; DISARM while armed and pending, ARM with DISARM,
//             ARM after DONE; unmapped, misaligned and read-only accesses;
//   random    all of it at random, with resets and per-byte strobes;
//   reset     the reset values of the register table (CAP_PARAMS, CAP_COUNTS, CAP_SEQ 0,
//             CAP_STATUS 0, the match registers 0) read before any capture, after a reset.
// Each test fails unless its events happened (matches, outputs, cancels, near misses, answers
//   of each region compared).
// Latency: none (testbench). Handshakes: the window request and its answer one cycle later.
module tb_dbg_cap #(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned K_MAX     = 16
);
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;


  logic clk;
  logic rst_n;
  logic win_valid;
  vtm_reg_req_t req;
  vtm_reg_rsp_t rsp;
  logic [CTX_LIMIT-1:0][TRC_TAG_W-1:0] ctx_tag;
  logic [NUM_LANES-1:0] dv;
  vtm_lane_in_t din;
  logic [NUM_LANES-1:0] ov;
  logic [NUM_LANES-1:0] ordy;
  vtm_lane_out_t [NUM_LANES-1:0] od;
  vtm_llr_surv_t [NUM_LANES-1:0] surv;

  vtm_dbg_cap #(
      .NUM_LANES(NUM_LANES),
      .K_MAX    (K_MAX)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .win_valid_i      (win_valid),
      .req_i            (req),
      .rsp_o            (rsp),
      .ctx_tag_i        (ctx_tag),
      .dist_lane_valid_i(dv),
      .dist_lane_data_i (din),
      .lane_rob_valid_i (ov),
      .lane_rob_ready_i (ordy),
      .lane_rob_data_i  (od),
      .lane_cap_surv_i  (surv)
  );

  `include "dbg_tb_drv.svh"
  `include "dbg_cap_model.svh"

dbg_tb_drv drv;
  dbg_cap_model model;
  int unsigned checks;
  // Knobs (per mille): a distributor vector, of which hit_pm match and miss_pm miss in one
  // field; a lane output valid, ready, and of the captured lane's outputs ohit_pm with the
  // captured sequence number; killed_pm of those killed.
  int unsigned in_pm, hit_pm, miss_pm, ov_pm, rdy_pm, ohit_pm, killed_pm;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The test sequence pushes items (dbg_tb_drv; IT_KNOBS: new knobs; a request may force a
  // match of the input or output in its cycle); the driver below takes them.
  bit started;
  bit force_in, force_out;

  localparam int unsigned InBits = $bits(vtm_lane_in_t);
  localparam int unsigned OutBits = $bits(vtm_lane_out_t);
  localparam int unsigned SurvBits = $bits(vtm_llr_surv_t);

  function automatic vtm_lane_in_t rnd_in();
    logic [InBits+31:0] b;
    for (int unsigned i = 0; i < InBits; i += 32) b[i+:32] = drv.rnd();
    return vtm_lane_in_t'(b[InBits-1:0]);
  endfunction

  // A vector as the distributor sends it: rows and columns at or above NT are 0.
  function automatic vtm_lane_in_t gen_in(bit hit, bit miss);
    vtm_lane_in_t d = rnd_in();
    d.params.nt = NT_W'(1 + drv.rnd() % 4);
    d.params.nr = NR_W'(d.params.nt + drv.rnd() % (5 - d.params.nt));
    d.params.k  = K_W'(1 + drv.rnd() % K_MAX);
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = 0; j < 4; j++) if (i >= d.params.nt || j >= d.params.nt) d.r[i][j] = '0;
      if (i >= d.params.nt) d.z[i] = '0;
    end
    if (hit || miss) begin
      d.tag.capture = 1'b1;
      d.tag.ring = model.ring;
      d.tag.vec_index = model.vec;
      d.tag.ctx = CTX_W'(drv.rnd());
      ctx_tag[d.tag.ctx] = model.tag;
      if (miss) begin
        case (drv.rnd() % 4)
          0: d.tag.capture = 1'b0;
          1: d.tag.ring = d.tag.ring ^ RING_W'(1 << (drv.rnd() % RING_W));
          2: ctx_tag[d.tag.ctx] = model.tag ^ TRC_TAG_W'(1 << (drv.rnd() % TRC_TAG_W));
          default: d.tag.vec_index = d.tag.vec_index ^ VCOUNT_W'(1 << (drv.rnd() % VCOUNT_W));
        endcase
      end
    end
    return d;
  endfunction

  // A lane output: LLR bytes at and above NT * m of the captured vector are 0, survivor
  // entries at and above its K are 0 (the lane's contract).
  function automatic void gen_out(int unsigned l, bit hit);
    logic [ OutBits+31:0] b;
    logic [SurvBits+31:0] s;
    for (int unsigned i = 0; i < OutBits; i += 32) b[i+:32] = drv.rnd();
    for (int unsigned i = 0; i < SurvBits; i += 32) s[i+:32] = drv.rnd();
    od[l] = vtm_lane_out_t'(b[OutBits-1:0]);
    surv[l] = vtm_llr_surv_t'(s[SurvBits-1:0]);
    od[l].tag.killed = drv.pm(killed_pm);
    if (model.in_known) begin
      for (int unsigned i = model.cap_nt * model.cap_bits; i < LLR_PER_VEC_MAX; i++) begin
        od[l].llr[i] = '0;
      end
      for (int unsigned e = model.cap_k; e < K_LIMIT; e++) surv[l][e] = '0;
    end
    if (hit) od[l].tag.seq = model.seq;
  endfunction

  function automatic void gen_inputs();
    dv  = '0;
    din = rnd_in();
    if (force_in || drv.pm(in_pm)) begin
      bit hit = force_in || drv.pm(hit_pm);
      din = gen_in(hit, !hit && drv.pm(miss_pm));
      dv[drv.rnd()%NUM_LANES] = 1'b1;
    end
    if (drv.rnd() % 64 == 0) ctx_tag[drv.rnd()%CTX_LIMIT] = TRC_TAG_W'(drv.rnd());
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      bit cap_lane = (l == model.lane) && model.pending;
      bit hit = (force_out && cap_lane) || drv.pm(ohit_pm);
      ov[l]   = (force_out && cap_lane) || drv.pm(ov_pm);
      ordy[l] = (force_out && cap_lane) || drv.pm(rdy_pm);
      gen_out(l, hit);
    end
  endfunction

  function automatic void check_outputs();
    if (model.rsp_due) begin
      checks++;
      drv.check_answer(req, rsp, model.rsp_data, model.rsp_err, model.rsp_data_known);
    end
  endfunction

  always @(negedge clk) begin
    force_in  = 1'b0;
    force_out = 1'b0;
    if (started) begin
      if (!rst_n && drv.reset_left == 0) rst_n = 1'b1;
      drv.cycle_items();
      if (drv.knob_new) begin
        in_pm = drv.knob[0];
        hit_pm = drv.knob[1];
        miss_pm = drv.knob[2];
        ov_pm = drv.knob[3];
        rdy_pm = drv.knob[4];
        ohit_pm = drv.knob[5];
        killed_pm = drv.knob[6];
      end
      if (drv.req_new) begin
        req = drv.req;
        force_in = drv.f_in;
        force_out = drv.f_out;
      end
      if (drv.reset_new) begin
        rst_n = 1'b0;
        model.reset();
      end
      drv.tick();
      if (drv.in_reset()) begin
        win_valid = 1'b0;
        gen_inputs();
      end else begin
        check_outputs();
        win_valid = drv.req_new;
        gen_inputs();
        model.step(drv.req_new, req, dv, din, ov, ordy, od, surv, ctx_tag);
      end
    end
  end

  function automatic void knobs(int unsigned i, int unsigned h, int unsigned m, int unsigned o,
                                int unsigned r, int unsigned oh, int unsigned kl);
    drv.push(IT_KNOBS, 0, i, h, m, o, r, oh, kl);
  endfunction

  task automatic drain();
    while (drv.busy()) @(negedge clk);
    @(negedge clk);
  endtask

  // Every mapped word of the window, and one unmapped word of each gap.
  function automatic void readout();
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) drv.rd(a);
    for (int unsigned a = 'hC40; a < 'hC90; a += 4) drv.rd(a);
    for (int unsigned a = 'hCC0; a < 'hCE0; a += 4) drv.rd(a);
    for (int unsigned e = 0; e < K_MAX; e++) begin
      for (int unsigned h = 0; h < 3; h++) drv.rd('hD00 + 16 * e + 4 * h);
    end
    drv.rd('hC20 + 4 * (drv.rnd() % 8));
    drv.rd('hC90 + 4 * (drv.rnd() % 12));
    drv.rd('hCE0 + 4 * (drv.rnd() % 8));
    drv.rd('hD0C + 16 * (drv.rnd() % 16));
    if (K_MAX < 16) drv.rd('hD00 + 16 * (K_MAX + drv.rnd() % (16 - K_MAX)));
    drv.rd('hE00 + 4 * (drv.rnd() % 128));
  endfunction

  function automatic void arm_with(int unsigned ring, int unsigned tag, int unsigned vec);
    drv.wr('hC08, ring);
    drv.wr('hC0C, tag);
    drv.wr('hC10, vec);
    drv.wr('hC00, 32'h1);
  endfunction

  task automatic test_directed();
    knobs(0, 0, 0, 300, 500, 0, 0);
    // Before any capture: status, the match registers, a read-only write, misaligned.
    drv.rd('hC04);
    drv.wr('hC04, 32'hFFFF_FFFF);
    drv.wr('hC14, 32'h1);
    drv.wr('hC44, 32'h1);
    drv.rd('hC02);
    drv.wr('hC09, 32'h1);
    // Arm; every near miss (random vectors, one field flipped), then a match.
    arm_with(drv.rnd() % 8, drv.rnd(), drv.rnd());
    knobs(600, 0, 1000, 300, 500, 0, 0);
    drv.idle(200);
    drv.rd('hC04);
    knobs(0, 0, 0, 300, 500, 0, 0);
    drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b1, 1'b0);  // match
    drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b1, 1'b0);  // a vector that would match: no longer armed
    drv.rd('hC04);
    readout();
    // Outputs of the captured lane with other sequence numbers, of other lanes with this one.
    knobs(0, 0, 0, 800, 800, 500, 300);
    drv.idle(20);
    knobs(0, 0, 0, 0, 0, 0, 300);
    drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b0, 1'b1);  // output
    drv.rd('hC04);
    readout();
    // CAP_CTRL writes in the cycle of a match: ARM (again), a write of neither bit, DISARM.
    arm_with(drv.rnd() % 8, drv.rnd(), drv.rnd());
    drv.request(1'b1, 'hC00, 32'h1, 4'hF, 1'b0, 1'b1, 1'b0);
    drv.rd('hC04);
    drv.request(1'b1, 'hC00, 32'h0, 4'hF, 1'b0, 1'b1, 1'b0);
    drv.rd('hC04);
    drv.request(1'b1, 'hC00, 32'h3, 4'h0, 1'b0, 1'b1, 1'b0);  // strobes 0: neither bit
    drv.rd('hC04);
    drv.request(1'b1, 'hC00, 32'h2, 4'h1, 1'b0, 1'b1, 1'b0);
    drv.rd('hC04);
    drv.wr('hC00, 32'h1);
    drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b1, 1'b0);  // match
    drv.request(1'b1, 'hC00, 32'h0, 4'hF, 1'b0, 1'b0, 1'b1);  // output cancelled
    drv.rd('hC04);
    drv.request(1'b1, 'hC00, 32'h1, 4'hF, 1'b0, 1'b0, 1'b1);  // ARM wins over the output
    drv.rd('hC04);
    drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b1, 1'b0);  // match
    drv.request(1'b1, 'hC00, 32'h2, 4'hF, 1'b0, 1'b0, 1'b1);  // DISARM wins over the output
    drv.rd('hC04);
    readout();
    // ARM and DISARM together: DISARM; DISARM while armed.
    drv.wr('hC00, 32'h3);
    drv.rd('hC04);
    drv.wr('hC00, 32'h1);
    drv.rd('hC04);
    drv.wr('hC00, 32'h2);
    drv.rd('hC04);
    // Per-byte writes of the match registers.
    for (int unsigned k = 0; k < 12; k++) begin
      drv.wr('hC08 + 4 * (drv.rnd() % 3), drv.rnd(), 4'(drv.rnd()));
      drv.rd('hC08 + 4 * (drv.rnd() % 3));
    end
    // Killed outputs: arm, match, killed output.
    for (int unsigned k = 0; k < 4; k++) begin
      arm_with(drv.rnd() % 8, drv.rnd(), drv.rnd());
      drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b1, 1'b0);
      knobs(0, 0, 0, 0, 0, 0, (k % 2) * 1000);
      drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b0, 1'b1);
      drv.rd('hC04);
      drv.rd('hC18);
    end
    drain();
  endtask

  task automatic test_random(int unsigned n);
    int unsigned resets = 0;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned c = drv.rnd() % 1000;
      if (c < 60) begin
        knobs(drv.rnd() % 1000, drv.rnd() % 300, drv.rnd() % 500, drv.rnd() % 1000,
              drv.rnd() % 1000, drv.rnd() % 300, drv.rnd() % 1000);
      end else if (c < 120) drv.wr('hC00, drv.rnd() & 32'h3, 4'(drv.rnd()));
      else if (c < 160) drv.wr('hC00, 32'h1);
      else if (c < 200) drv.wr('hC08 + 4 * (drv.rnd() % 3), drv.rnd(), 4'(drv.rnd()));
      else if (c < 220) drv.wr('hC08 + 4 * (drv.rnd() % 3), drv.rnd() % 4);
      else if (c < 400) drv.rd('hC04);
      else if (c < 600) drv.rd('hC00 + 4 * (drv.rnd() % 256));
      else if (c < 650) drv.rd('hC00 + (drv.rnd() % 1024));
      else if (c < 700) drv.wr('hC00 + 4 * (drv.rnd() % 256), drv.rnd(), 4'(drv.rnd()));
      else if (c < 720) drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b1, 1'b0);
      else if (c < 740) drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b0, 1'b1);
      else if (c < 750)
        drv.request(1'b1, 'hC00, drv.rnd(), 4'(drv.rnd()), 1'b0, drv.rnd() % 2, drv.rnd() % 2);
      else if (c < 753) begin
        drv.do_reset(1 + drv.rnd() % 3);
        resets++;
      end else if (c < 756) readout();
      else drv.idle(1 + drv.rnd() % 8);
      if (drv.items.size() > 64) drain();
    end
    drain();
    if (resets == 0) drv.fail("no reset");
  endtask

  task automatic test_reset();
    model.strict_reset = 1'b1;
    model.reset();
    knobs(0, 0, 0, 500, 500, 0, 0);
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) drv.rd(a);
    arm_with(drv.rnd() % 8, drv.rnd(), drv.rnd());
    drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b1, 1'b0);
    drv.request(1'b0, 'hC04, 0, 0, 1'b0, 1'b0, 1'b1);
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) drv.rd(a);
    drv.do_reset(2);
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) drv.rd(a);
    drain();
  endtask

  initial begin
    started = 1'b0;
    checks = 0;
    in_pm = 0;
    hit_pm = 0;
    miss_pm = 0;
    ov_pm = 0;
    rdy_pm = 0;
    ohit_pm = 0;
    killed_pm = 0;
    force_in = 1'b0;
    force_out = 1'b0;
    drv = new("tb_dbg_cap", 1_000_000);
    model = new();
    win_valid = 1'b0;
    req = '0;
    dv = '0;
    din = '0;
    ov = '0;
    ordy = '0;
    od = '0;
    surv = '0;
    for (int unsigned c = 0; c < CTX_LIMIT; c++) ctx_tag[c] = TRC_TAG_W'(drv.rnd());
    rst_n = 1'b0;
    drv.reset_left = 3;
    started = 1'b1;
    case (drv.test_name)
      "directed": test_directed();
      "random": test_random(20000);
      "reset": test_reset();
      default: drv.fail($sformatf("unknown test %s", drv.test_name));
    endcase
    drv.idle(4);
    drain();
    $display("tb_dbg_cap %s: %0d cycles, %0d answers checked (%0d not compared: undefined)",
             drv.test_name, drv.cycle, checks, model.n_unknown);
    $display("  matches %0d, outputs %0d (%0d killed), cancelled by CAP_CTRL %0d + %0d, ARM %0d,",
             model.n_in_match, model.n_out_match, model.n_killed, model.n_cancel_in,
             model.n_cancel_out, model.n_arm);
    $display("  DISARM %0d, near misses %0d %0d %0d %0d (flag ring tag vec) %0d (not armed),",
             model.n_disarm, model.n_miss[0], model.n_miss[1], model.n_miss[2], model.n_miss[3],
             model.n_miss[4]);
    $display("  outputs with another sequence number %0d, another lane %0d; answers by region",
             model.n_seq_miss, model.n_lane_miss);
    $display("  %0d %0d %0d %0d %0d %0d %0d %0d (ctrl, status/ids, sizes, R, z, LLR, surv, err)",
             model.n_reads[0], model.n_reads[1], model.n_reads[2], model.n_reads[3],
             model.n_reads[4], model.n_reads[5], model.n_reads[6], model.n_reads[7]);
    if (checks == 0) drv.fail("no answer checked");
    if (drv.test_name != "reset") begin
      if (model.n_in_match == 0 || model.n_out_match == 0) drv.fail("no match or no output");
      if (model.n_cancel_in == 0 || model.n_cancel_out == 0) drv.fail("no cancelled match");
      if (model.n_killed == 0 || model.n_disarm == 0) drv.fail("no killed output or no DISARM");
      for (int i = 0; i < 5; i++)
      if (model.n_miss[i] == 0) drv.fail($sformatf("no near miss %0d", i));
      if (model.n_seq_miss == 0) drv.fail("no output of the lane with another sequence number");
      if (NUM_LANES > 1 && model.n_lane_miss == 0) drv.fail("no output of another lane");
      for (int i = 0; i < 8; i++)
      if (model.n_reads[i] == 0) drv.fail($sformatf("no answer %0d", i));
    end
    drv.finish();
  end

endmodule
