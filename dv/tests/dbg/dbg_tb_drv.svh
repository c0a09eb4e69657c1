// dbg_tb_drv: the driver frame that the debug unit's testbenches share (tb_dbg_cnt,
//   tb_dbg_trace, tb_dbg_cap, tb_dbg_evt, tb_dbg_unit), included in each at module scope.
// Function: dbg_tb_drv holds the test's name, seed and cycle watchdog (+TEST=<name>,
//   +SEED=<n>, +WATCHDOG=<cycles>), the xorshift random source, the error count (fail; the test
//   stops at MaxErrors), the cycle count with its watchdog, the comparison of a register answer
//   with its model's and the result line (TEST PASSED or TEST FAILED). For the benches that
//   drive a register window it also holds the item queue that the test sequence fills and the
//   bench's negedge driver empties (cycle_items): knob and pattern items, which take no cycle,
//   then one request, run of idle cycles or reset per cycle. dbg_tb_hs (NQ engines, NL lanes,
//   NR rings) draws the observed handshakes and status levels of vtm_dbg_evt_t within their
//   protocols, from the occupancies of dbg_evt_model (tb_dbg_evt, tb_dbg_unit).
// Latency: none (testbench). Handshakes: none.

typedef enum int unsigned {
  IT_REQ,    // a request in one cycle
  IT_IDLE,   // n cycles without a request
  IT_KNOBS,  // new knobs of the bench (takes no cycle)
  IT_AUX,    // a one-cycle input pattern of the bench in the next cycle (takes no cycle)
  IT_RESET   // n cycles of reset
} dbg_item_kind_e;

typedef struct {
  dbg_item_kind_e             kind;
  vtm_regs_pkg::vtm_reg_req_t req;
  int unsigned                n;
  bit                         f_in;   // tb_dbg_cap: the distributor's vector forced to match
  bit                         f_out;  // tb_dbg_cap: the captured lane's output forced
  int unsigned                k[7];   // knob or pattern values
} dbg_item_t;

class dbg_tb_drv;
  localparam int unsigned MaxErrors = 20;

  string tb;
  string test_name;
  int unsigned cycle;
  int unsigned watchdog;
  int unsigned errors;
  int unsigned rng_state;
  dbg_item_t items[$];
  int unsigned idle_left;
  int unsigned reset_left;
  // What cycle_items took in this cycle.
  bit knob_new, aux_new, req_new, reset_new;
  int unsigned knob[7];
  int unsigned aux[7];
  vtm_regs_pkg::vtm_reg_req_t req;
  bit f_in, f_out;

  // tb: the testbench's name (in the messages); watchdog_default: without +WATCHDOG.
  function new(string tb, int unsigned watchdog_default);
    this.tb = tb;
    cycle = 0;
    errors = 0;
    idle_left = 0;
    reset_left = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", rng_state)) rng_state = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = watchdog_default;
    rng_state = rng_state * 2654435761 + 12345;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // True with p per mille.
  function bit pm(int unsigned p);
    return (rnd() % 1000) < p;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR cycle %0d (%s): %s", cycle, test_name, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "%s: too many errors", tb);
    end
  endfunction

  // One cycle of the test, counted; the watchdog stops a test that does not finish.
  function void tick();
    cycle++;
    if (cycle > watchdog) begin
      $display("ERROR (%s): watchdog, test not finished after %0d cycles", test_name, watchdog);
      $display("TEST FAILED");
      $fatal(1, "%s: watchdog", tb);
    end
  endfunction

  // The answer to req against the model's: the error flag, and the data when known.
  function void check_answer(vtm_regs_pkg::vtm_reg_req_t req, vtm_regs_pkg::vtm_reg_rsp_t rsp,
                             logic [31:0] data, bit err, bit known);
    if (rsp.slverr !== err || (known && rsp.rdata !== data)) begin
      fail($sformatf(
           "answer of 0x%03h (%s): data 0x%08h err %b, model 0x%08h err %b",
           req.addr,
           req.write ? "write" : "read",
           rsp.rdata,
           rsp.slverr,
           data,
           err
           ));
    end
  endfunction

  function void finish();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Item queue of a register-window bench
  // ---------------------------------------------------------------------------------------------
  function void push(dbg_item_kind_e kind, int unsigned n, int unsigned k0 = 0, int unsigned k1 = 0,
                     int unsigned k2 = 0, int unsigned k3 = 0, int unsigned k4 = 0,
                     int unsigned k5 = 0, int unsigned k6 = 0);
    dbg_item_t it;
    it.kind = kind;
    it.req = '0;
    it.n = n;
    it.f_in = 1'b0;
    it.f_out = 1'b0;
    it.k = '{k0, k1, k2, k3, k4, k5, k6};
    items.push_back(it);
  endfunction

  function void idle(int unsigned n);
    if (n > 0) push(IT_IDLE, n);
  endfunction

  function void do_reset(int unsigned n);
    push(IT_RESET, n);
  endfunction

  // A request; then one or two idle cycles unless back is set (the answer is checked in the
  // cycle after the request). f_in, f_out: tb_dbg_cap's forced match in the request's cycle.
  function void request(bit wr, int unsigned addr, logic [31:0] data, logic [3:0] strb,
                        bit back = 1'b0, bit f_in = 1'b0, bit f_out = 1'b0);
    dbg_item_t it;
    it.kind = IT_REQ;
    it.req.write = wr;
    it.req.addr = vtm_pkg::APB_AW'(addr);
    it.req.wdata = data;
    it.req.strb = wr ? strb : 4'h0;
    it.n = 0;
    it.f_in = f_in;
    it.f_out = f_out;
    it.k = '{default: 0};
    items.push_back(it);
    if (!back) idle(1 + rnd() % 2);
  endfunction

  function void rd(int unsigned addr);
    request(1'b0, addr, rnd(), 4'h0);
  endfunction

  function void wr(int unsigned addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    request(1'b1, addr, data, strb);
  endfunction

  // Items still to drive (the bench's drain waits while this holds).
  function bit busy();
    return items.size() > 0 || idle_left > 0 || reset_left > 0;
  endfunction

  // The items of this cycle, when no idle run or reset is under way: knob and pattern items
  // (they take no cycle), then one request, idle run (its count starts) or reset (its count
  // starts). What was taken: knob_new and aux_new (knob and aux hold the last such item's
  // values), req_new (req, f_in, f_out), reset_new.
  function void cycle_items();
    dbg_item_t it;
    knob_new  = 1'b0;
    aux_new   = 1'b0;
    req_new   = 1'b0;
    reset_new = 1'b0;
    while (reset_left == 0 && idle_left == 0 && items.size() > 0) begin
      it = items.pop_front();
      case (it.kind)
        IT_KNOBS: begin
          knob = it.k;
          knob_new = 1'b1;
        end
        IT_AUX: begin
          aux = it.k;
          aux_new = 1'b1;
        end
        IT_REQ: begin
          req = it.req;
          f_in = it.f_in;
          f_out = it.f_out;
          req_new = 1'b1;
          return;
        end
        IT_IDLE: idle_left = it.n;
        IT_RESET: begin
          reset_left = it.n;
          reset_new  = 1'b1;
        end
        default: ;
      endcase
    end
  endfunction

  // After cycle_items, once per cycle: 1 in a cycle of reset (counted down), else 0 (an idle cycle
  // counted down).
  function bit in_reset();
    if (reset_left > 0) begin
      reset_left--;
      return 1'b1;
    end
    if (idle_left > 0) idle_left--;
    return 1'b0;
  endfunction
endclass

// Observed handshakes and status levels within their protocols: no more than 16 read and 8
// write bursts outstanding, no read data or write response without a burst outstanding, no last
// element, last y vector, last output vector, replay output or lane output without a holding,
// one tile command and one distributor vector per cycle at most.
class dbg_tb_hs #(
    int unsigned NQ = 1,
    int unsigned NL = 1,
    int unsigned NR = 1
);
  dbg_tb_drv drv;

  function new(dbg_tb_drv drv);
    this.drv = drv;
  endfunction

  // ev with the entries of the NQ engines, NL lanes and NR rings and the block's handshakes
  // drawn (the others kept), from the knobs (per mille: p_v valid, p_r ready, p_l last and
  // first flags, p_s status levels, p_thr throttled levels) and the model's occupancies before
  // the cycle; desc_last drawn at p_s when with_desc is set.
  function vtm_dbg_pkg::vtm_dbg_evt_t gen(
      vtm_dbg_pkg::vtm_dbg_evt_t ev_in, int unsigned rd_out, int unsigned wr_out,
      int unsigned tb_occ[NQ], int unsigned qr_occ[NQ], int unsigned rep_held[NQ],
      int unsigned lane_occ[NL], int unsigned p_v, int unsigned p_r, int unsigned p_l,
      int unsigned p_s, int unsigned p_thr, bit with_desc);
    vtm_dbg_pkg::vtm_dbg_evt_t ev = ev_in;
    int unsigned cmd_e, dl;
    // AXI.
    ev.m_axi_arvalid = drv.pm(p_v);
    ev.m_axi_arready = drv.pm(p_r) && rd_out < 16;
    ev.m_axi_rvalid  = drv.pm(p_v) && rd_out > 0;
    ev.m_axi_rready  = drv.pm(p_r);
    ev.m_axi_rlast   = drv.pm(p_l);
    ev.m_axi_awvalid = drv.pm(p_v);
    ev.m_axi_awready = drv.pm(p_r) && wr_out < 8;
    ev.m_axi_wvalid  = drv.pm(p_v);
    ev.m_axi_wready  = drv.pm(p_r);
    ev.m_axi_bvalid  = drv.pm(p_v) && wr_out > 0;
    ev.m_axi_bready  = drv.pm(p_r);
    if (with_desc) ev.desc_last = drv.pm(p_s);
    ev.dist_no_credit = drv.pm(p_s);
    ev.dist_no_slot = drv.pm(p_s);
    // Engines: one tile command at most per cycle (the dispatcher's shared command).
    cmd_e = drv.pm(p_v) ? drv.rnd() % NQ : NQ;
    for (int unsigned e = 0; e < NQ; e++) begin
      int unsigned lasts = tb_occ[e];
      vtm_dbg_pkg::vtm_dbg_eng_evt_t g = '0;
      g.jm_tb_cmd_valid = (e == cmd_e);
      g.jm_tb_cmd_ready = drv.pm(p_r) && tb_occ[e] < 12;
      g.tb_qr_valid = drv.pm(p_v);
      g.tb_qr_ready = drv.pm(p_r);
      g.tb_qr_first = drv.pm(p_l);
      g.tb_qr_last = drv.pm(p_l);
      if (g.tb_qr_valid && g.tb_qr_ready) begin
        if (g.tb_qr_last) begin
          if (lasts > 0) lasts--;
          else g.tb_qr_last = 1'b0;
        end
        if (g.tb_qr_first && qr_occ[e] >= 12) g.tb_qr_first = 1'b0;
      end
      g.tb_rep_valid = drv.pm(p_v);
      g.tb_rep_ready = drv.pm(p_r) && rep_held[e] < 10;
      g.tb_rep_last  = drv.pm(p_l);
      if (g.tb_rep_valid && g.tb_rep_ready && g.tb_rep_last && lasts == 0) g.tb_rep_last = 1'b0;
      g.qr_dist_valid = drv.pm(p_v);
      g.qr_dist_ready = drv.pm(p_r);
      g.qr_dist_last  = drv.pm(p_l);
      if (g.qr_dist_valid && g.qr_dist_ready && qr_occ[e] == 0) g.qr_dist_last = 1'b0;
      g.qr_rep_valid = drv.pm(p_v);
      g.qr_rep_ready = drv.pm(p_r);
      g.rep_dist_valid = drv.pm(p_v) && rep_held[e] > 0;
      g.rep_dist_ready = drv.pm(p_r);
      g.rep_dist_last = drv.pm(p_l);
      g.gated = drv.pm(p_s);
      ev.eng[e] = g;
    end
    // Lanes: one distributor vector at most per cycle.
    dl = drv.pm(p_v) ? drv.rnd() % NL : NL;
    for (int unsigned l = 0; l < NL; l++) begin
      vtm_dbg_pkg::vtm_dbg_lane_evt_t g = '0;
      g.dist_lane_valid = (l == dl) && lane_occ[l] < 20;
      g.lane_rob_valid = drv.pm(p_v) && lane_occ[l] > 0;
      g.lane_rob_ready = drv.pm(p_r);
      g.dp_used = vtm_pkg::DP_CNT_W'(drv.rnd());
      g.relaxed_fills = vtm_pkg::DP_CNT_W'(drv.rnd());
      g.starved = drv.pm(p_s);
      g.dp_hold = drv.pm(p_s);
      g.gated = drv.pm(p_s);
      ev.lane[l] = g;
    end
    for (int unsigned r = 0; r < NR; r++) ev.throttled[r] = drv.pm(p_thr);
    return ev;
  endfunction
endclass
