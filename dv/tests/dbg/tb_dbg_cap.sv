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

  localparam int unsigned MaxErrors = 20;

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

  `include "dbg_cap_model.svh"

dbg_cap_model model;
  int unsigned cycle;
  int unsigned watchdog;
  int unsigned errors;
  int unsigned rng_state;
  int unsigned checks;
  string test_name;
  // Knobs (per mille): a distributor vector, of which hit_pm match and miss_pm miss in one
  // field; a lane output valid, ready, and of the captured lane's outputs ohit_pm with the
  // captured sequence number; killed_pm of those killed.
  int unsigned in_pm, hit_pm, miss_pm, ov_pm, rdy_pm, ohit_pm, killed_pm;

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
      $fatal(1, "tb_dbg_cap: too many errors");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef enum int unsigned {
    IT_REQ,    // a request in one cycle (with a forced match of the input or output)
    IT_IDLE,   // n cycles without a request
    IT_KNOBS,  // new knobs (takes no cycle)
    IT_RESET   // n cycles of reset
  } item_kind_e;
  typedef struct {
    item_kind_e   kind;
    vtm_reg_req_t req;
    int unsigned  n;
    bit           force_in;
    bit           force_out;
    int unsigned  k[7];
  } item_t;
  item_t items[$];
  int unsigned idle_left;
  int unsigned reset_left;
  bit started;
  bit force_in, force_out;

  localparam int unsigned InBits = $bits(vtm_lane_in_t);
  localparam int unsigned OutBits = $bits(vtm_lane_out_t);
  localparam int unsigned SurvBits = $bits(vtm_llr_surv_t);

  function automatic vtm_lane_in_t rnd_in();
    logic [InBits+31:0] b;
    for (int unsigned i = 0; i < InBits; i += 32) b[i+:32] = rnd();
    return vtm_lane_in_t'(b[InBits-1:0]);
  endfunction

  // A vector as the distributor sends it: rows and columns at or above NT are 0.
  function automatic vtm_lane_in_t gen_in(bit hit, bit miss);
    vtm_lane_in_t d = rnd_in();
    d.params.nt = NT_W'(1 + rnd() % 4);
    d.params.nr = NR_W'(d.params.nt + rnd() % (5 - d.params.nt));
    d.params.k  = K_W'(1 + rnd() % K_MAX);
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = 0; j < 4; j++) if (i >= d.params.nt || j >= d.params.nt) d.r[i][j] = '0;
      if (i >= d.params.nt) d.z[i] = '0;
    end
    if (hit || miss) begin
      d.tag.capture = 1'b1;
      d.tag.ring = model.ring;
      d.tag.vec_index = model.vec;
      d.tag.ctx = CTX_W'(rnd());
      ctx_tag[d.tag.ctx] = model.tag;
      if (miss) begin
        case (rnd() % 4)
          0: d.tag.capture = 1'b0;
          1: d.tag.ring = d.tag.ring ^ RING_W'(1 << (rnd() % RING_W));
          2: ctx_tag[d.tag.ctx] = model.tag ^ TRC_TAG_W'(1 << (rnd() % TRC_TAG_W));
          default: d.tag.vec_index = d.tag.vec_index ^ VCOUNT_W'(1 << (rnd() % VCOUNT_W));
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
    for (int unsigned i = 0; i < OutBits; i += 32) b[i+:32] = rnd();
    for (int unsigned i = 0; i < SurvBits; i += 32) s[i+:32] = rnd();
    od[l] = vtm_lane_out_t'(b[OutBits-1:0]);
    surv[l] = vtm_llr_surv_t'(s[SurvBits-1:0]);
    od[l].tag.killed = pm(killed_pm);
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
    if (force_in || pm(in_pm)) begin
      bit hit = force_in || pm(hit_pm);
      din = gen_in(hit, !hit && pm(miss_pm));
      dv[rnd()%NUM_LANES] = 1'b1;
    end
    if (rnd() % 64 == 0) ctx_tag[rnd()%CTX_LIMIT] = TRC_TAG_W'(rnd());
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      bit cap_lane = (l == model.lane) && model.pending;
      bit hit = (force_out && cap_lane) || pm(ohit_pm);
      ov[l]   = (force_out && cap_lane) || pm(ov_pm);
      ordy[l] = (force_out && cap_lane) || pm(rdy_pm);
      gen_out(l, hit);
    end
  endfunction

  function automatic void check_outputs();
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

  always @(negedge clk) begin
    bit v;
    item_t it;
    v = 1'b0;
    force_in = 1'b0;
    force_out = 1'b0;
    if (!rst_n && reset_left == 0) rst_n = 1'b1;
    if (started && reset_left == 0 && idle_left == 0) begin
      while (items.size() > 0 && items[0].kind == IT_KNOBS) begin
        in_pm = items[0].k[0];
        hit_pm = items[0].k[1];
        miss_pm = items[0].k[2];
        ov_pm = items[0].k[3];
        rdy_pm = items[0].k[4];
        ohit_pm = items[0].k[5];
        killed_pm = items[0].k[6];
        void'(items.pop_front());
      end
      if (items.size() > 0) begin
        it = items.pop_front();
        case (it.kind)
          IT_REQ: begin
            v = 1'b1;
            req = it.req;
            force_in = it.force_in;
            force_out = it.force_out;
          end
          IT_IDLE: idle_left = it.n;
          IT_RESET: begin
            reset_left = it.n;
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
      $fatal(1, "tb_dbg_cap: watchdog");
    end
    if (reset_left > 0) begin
      reset_left--;
      win_valid = 1'b0;
      gen_inputs();
    end else if (started) begin
      if (idle_left > 0) idle_left--;
      check_outputs();
      win_valid = v;
      gen_inputs();
      model.step(v, req, dv, din, ov, ordy, od, surv, ctx_tag);
    end
  end

  function automatic void push_req(bit wr, int unsigned addr, logic [31:0] data, logic [3:0] strb,
                                   bit f_in, bit f_out);
    item_t it;
    it.kind = IT_REQ;
    it.req.write = wr;
    it.req.addr = APB_AW'(addr);
    it.req.wdata = data;
    it.req.strb = wr ? strb : 4'h0;
    it.force_in = f_in;
    it.force_out = f_out;
    items.push_back(it);
    idle(1 + rnd() % 2);
  endfunction

  function automatic void idle(int unsigned n);
    item_t it;
    if (n == 0) return;
    it.kind = IT_IDLE;
    it.n = n;
    items.push_back(it);
  endfunction

  function automatic void knobs(int unsigned i, int unsigned h, int unsigned m, int unsigned o,
                                int unsigned r, int unsigned oh, int unsigned kl);
    item_t it;
    it.kind = IT_KNOBS;
    it.k = '{i, h, m, o, r, oh, kl};
    items.push_back(it);
  endfunction

  function automatic void rd(int unsigned addr);
    push_req(1'b0, addr, rnd(), 4'h0, 1'b0, 1'b0);
  endfunction

  function automatic void wr(int unsigned addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    push_req(1'b1, addr, data, strb, 1'b0, 1'b0);
  endfunction

  task automatic drain();
    while (items.size() > 0 || idle_left > 0 || reset_left > 0) @(negedge clk);
    @(negedge clk);
  endtask

  function automatic void do_reset(int unsigned n);
    item_t it;
    it.kind = IT_RESET;
    it.n = n;
    items.push_back(it);
  endfunction

  // Every mapped word of the window, and one unmapped word of each gap.
  function automatic void readout();
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) rd(a);
    for (int unsigned a = 'hC40; a < 'hC90; a += 4) rd(a);
    for (int unsigned a = 'hCC0; a < 'hCE0; a += 4) rd(a);
    for (int unsigned e = 0; e < K_MAX; e++) begin
      for (int unsigned h = 0; h < 3; h++) rd('hD00 + 16 * e + 4 * h);
    end
    rd('hC20 + 4 * (rnd() % 8));
    rd('hC90 + 4 * (rnd() % 12));
    rd('hCE0 + 4 * (rnd() % 8));
    rd('hD0C + 16 * (rnd() % 16));
    if (K_MAX < 16) rd('hD00 + 16 * (K_MAX + rnd() % (16 - K_MAX)));
    rd('hE00 + 4 * (rnd() % 128));
  endfunction

  function automatic void arm_with(int unsigned ring, int unsigned tag, int unsigned vec);
    wr('hC08, ring);
    wr('hC0C, tag);
    wr('hC10, vec);
    wr('hC00, 32'h1);
  endfunction

  task automatic test_directed();
    knobs(0, 0, 0, 300, 500, 0, 0);
    // Before any capture: status, the match registers, a read-only write, misaligned.
    rd('hC04);
    wr('hC04, 32'hFFFF_FFFF);
    wr('hC14, 32'h1);
    wr('hC44, 32'h1);
    rd('hC02);
    wr('hC09, 32'h1);
    // Arm; every near miss (random vectors, one field flipped), then a match.
    arm_with(rnd() % 8, rnd(), rnd());
    knobs(600, 0, 1000, 300, 500, 0, 0);
    idle(200);
    rd('hC04);
    knobs(0, 0, 0, 300, 500, 0, 0);
    push_req(1'b0, 'hC04, 0, 0, 1'b1, 1'b0);  // match
    push_req(1'b0, 'hC04, 0, 0, 1'b1, 1'b0);  // a vector that would match: no longer armed
    rd('hC04);
    readout();
    // Outputs of the captured lane with other sequence numbers, of other lanes with this one.
    knobs(0, 0, 0, 800, 800, 500, 300);
    idle(20);
    knobs(0, 0, 0, 0, 0, 0, 300);
    push_req(1'b0, 'hC04, 0, 0, 1'b0, 1'b1);  // output
    rd('hC04);
    readout();
    // CAP_CTRL writes in the cycle of a match: ARM (again), a write of neither bit, DISARM.
    arm_with(rnd() % 8, rnd(), rnd());
    push_req(1'b1, 'hC00, 32'h1, 4'hF, 1'b1, 1'b0);
    rd('hC04);
    push_req(1'b1, 'hC00, 32'h0, 4'hF, 1'b1, 1'b0);
    rd('hC04);
    push_req(1'b1, 'hC00, 32'h3, 4'h0, 1'b1, 1'b0);  // strobes 0: neither bit
    rd('hC04);
    push_req(1'b1, 'hC00, 32'h2, 4'h1, 1'b1, 1'b0);
    rd('hC04);
    wr('hC00, 32'h1);
    push_req(1'b0, 'hC04, 0, 0, 1'b1, 1'b0);  // match
    push_req(1'b1, 'hC00, 32'h0, 4'hF, 1'b0, 1'b1);  // output cancelled
    rd('hC04);
    push_req(1'b1, 'hC00, 32'h1, 4'hF, 1'b0, 1'b1);  // ARM wins over the output
    rd('hC04);
    push_req(1'b0, 'hC04, 0, 0, 1'b1, 1'b0);  // match
    push_req(1'b1, 'hC00, 32'h2, 4'hF, 1'b0, 1'b1);  // DISARM wins over the output
    rd('hC04);
    readout();
    // ARM and DISARM together: DISARM; DISARM while armed.
    wr('hC00, 32'h3);
    rd('hC04);
    wr('hC00, 32'h1);
    rd('hC04);
    wr('hC00, 32'h2);
    rd('hC04);
    // Per-byte writes of the match registers.
    for (int unsigned k = 0; k < 12; k++) begin
      wr('hC08 + 4 * (rnd() % 3), rnd(), 4'(rnd()));
      rd('hC08 + 4 * (rnd() % 3));
    end
    // Killed outputs: arm, match, killed output.
    for (int unsigned k = 0; k < 4; k++) begin
      arm_with(rnd() % 8, rnd(), rnd());
      push_req(1'b0, 'hC04, 0, 0, 1'b1, 1'b0);
      knobs(0, 0, 0, 0, 0, 0, (k % 2) * 1000);
      push_req(1'b0, 'hC04, 0, 0, 1'b0, 1'b1);
      rd('hC04);
      rd('hC18);
    end
    drain();
  endtask

  task automatic test_random(int unsigned n);
    int unsigned resets = 0;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned c = rnd() % 1000;
      if (c < 60) begin
        knobs(rnd() % 1000, rnd() % 300, rnd() % 500, rnd() % 1000, rnd() % 1000, rnd() % 300,
              rnd() % 1000);
      end else if (c < 120) wr('hC00, rnd() & 32'h3, 4'(rnd()));
      else if (c < 160) wr('hC00, 32'h1);
      else if (c < 200) wr('hC08 + 4 * (rnd() % 3), rnd(), 4'(rnd()));
      else if (c < 220) wr('hC08 + 4 * (rnd() % 3), rnd() % 4);
      else if (c < 400) rd('hC04);
      else if (c < 600) rd('hC00 + 4 * (rnd() % 256));
      else if (c < 650) rd('hC00 + (rnd() % 1024));
      else if (c < 700) wr('hC00 + 4 * (rnd() % 256), rnd(), 4'(rnd()));
      else if (c < 720) push_req(1'b0, 'hC04, 0, 0, 1'b1, 1'b0);
      else if (c < 740) push_req(1'b0, 'hC04, 0, 0, 1'b0, 1'b1);
      else if (c < 750) push_req(1'b1, 'hC00, rnd(), 4'(rnd()), rnd() % 2, rnd() % 2);
      else if (c < 753) begin
        do_reset(1 + rnd() % 3);
        resets++;
      end else if (c < 756) readout();
      else idle(1 + rnd() % 8);
      if (items.size() > 64) drain();
    end
    drain();
    if (resets == 0) fail("no reset");
  endtask

  task automatic test_reset();
    model.strict_reset = 1'b1;
    model.reset();
    knobs(0, 0, 0, 500, 500, 0, 0);
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) rd(a);
    arm_with(rnd() % 8, rnd(), rnd());
    push_req(1'b0, 'hC04, 0, 0, 1'b1, 1'b0);
    push_req(1'b0, 'hC04, 0, 0, 1'b0, 1'b1);
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) rd(a);
    do_reset(2);
    for (int unsigned a = 'hC00; a < 'hC20; a += 4) rd(a);
    drain();
  endtask

  initial begin
    errors = 0;
    started = 1'b0;
    cycle = 0;
    checks = 0;
    idle_left = 0;
    in_pm = 0;
    hit_pm = 0;
    miss_pm = 0;
    ov_pm = 0;
    rdy_pm = 0;
    ohit_pm = 0;
    killed_pm = 0;
    force_in = 1'b0;
    force_out = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", rng_state)) rng_state = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 1_000_000;
    rng_state = rng_state * 2654435761 + 12345;
    if (rng_state == 0) rng_state = 1;
    model = new();
    win_valid = 1'b0;
    req = '0;
    dv = '0;
    din = '0;
    ov = '0;
    ordy = '0;
    od = '0;
    surv = '0;
    for (int unsigned c = 0; c < CTX_LIMIT; c++) ctx_tag[c] = TRC_TAG_W'(rnd());
    rst_n = 1'b0;
    reset_left = 3;
    started = 1'b1;
    case (test_name)
      "directed": test_directed();
      "random": test_random(20000);
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(4);
    drain();
    $display("tb_dbg_cap %s: %0d cycles, %0d answers checked (%0d not compared: undefined)",
             test_name, cycle, checks, model.n_unknown);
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
    if (checks == 0) fail("no answer checked");
    if (test_name != "reset") begin
      if (model.n_in_match == 0 || model.n_out_match == 0) fail("no match or no output");
      if (model.n_cancel_in == 0 || model.n_cancel_out == 0) fail("no cancelled match");
      if (model.n_killed == 0 || model.n_disarm == 0) fail("no killed output or no DISARM");
      for (int i = 0; i < 5; i++) if (model.n_miss[i] == 0) fail($sformatf("no near miss %0d", i));
      if (model.n_seq_miss == 0) fail("no output of the lane with another sequence number");
      if (NUM_LANES > 1 && model.n_lane_miss == 0) fail("no output of another lane");
      for (int i = 0; i < 8; i++) if (model.n_reads[i] == 0) fail($sformatf("no answer %0d", i));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
